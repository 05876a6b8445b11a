// Link unit test: fake slices, a home-agent model per socket and a
// scoreboard around the slice-to-link crossbar, the links and the fill
// crossbar. Expected answers come from the home model and the request
// records, never from the design.
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_link.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#ifdef TRACE_ON
#include "verilated_fst_c.h"
#endif

namespace {

#ifdef TB_SMALL
constexpr int kSlices = 1;
constexpr int kLinks = 1;
#else
constexpr int kSlices = 2;
constexpr int kLinks = 2;
#endif

// Link specification figures
constexpr int kTrackers = 128;
constexpr int kCmpGrant = 16;
constexpr int kHreqGrant = 32;
// The socket answers an LRST within this many cycles, and the bridge sends
// its first LRST no earlier than this many cycles after reset
constexpr int64_t kLrstAnswerBound = 512;
constexpr int kLineBits = 512;
constexpr int kLineAddrBits = 42;

// Message opcodes
enum Op : int {
  kMsgRd = 0x1,
  kMsgWr = 0x2,
  kMsgAtom = 0x3,
  kMsgLrst = 0x4,
  kMsgHrdData = 0x5,
  kMsgHwrAck = 0x6,
  kMsgHerr = 0x7,
  kMsgAck = 0x8,
  kMsgData = 0x9,
  kMsgErr = 0xA,
  kMsgPoison = 0xB,
  kMsgLrstAck = 0xC,
  kMsgHrd = 0xD,
  kMsgHwr = 0xE,
};

enum Kind : int { kRead = 0, kWrite = 1, kAtomic = 2 };
enum Status : int { kOk = 0, kTimeout = 1, kPoison = 2, kLinkErr = 3 };
enum ErrType : int { kErrAnswer = 1, kErrPoison = 2, kErrTimeout = 3, kErrFreeTag = 4, kErrBeforeAck = 5 };

const char* kStatusName[] = {"ok", "timeout", "poison", "link_err"};

uint64_t g_cycle = 0;
int g_errors = 0;

void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::fprintf(stderr, "ERROR cycle %" PRIu64 ": ", g_cycle);
  std::vfprintf(stderr, format, args);
  std::fprintf(stderr, "\n");
  va_end(args);
  if (++g_errors >= 20) {
    std::fprintf(stderr, "too many errors\n");
    std::exit(1);
  }
}

// -----------------------------------------------------------------------------
// Port bit access
// -----------------------------------------------------------------------------
uint64_t field_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

inline uint64_t get_bits(uint64_t value, int lsb, int width) {
  return (value >> lsb) & field_mask(width);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, int lsb, int width) {
  uint64_t result = 0;
  for (int bit = 0; bit < width; ++bit) {
    int at = lsb + bit;
    if ((value[at / 32] >> (at % 32)) & 1u) result |= 1ull << bit;
  }
  return result;
}

template <typename T>
void set_bits(T& value, int lsb, int width, uint64_t field) {
  uint64_t mask = field_mask(width) << lsb;
  value = static_cast<T>((static_cast<uint64_t>(value) & ~mask) | ((field << lsb) & mask));
}

template <std::size_t N>
void set_bits(VlWide<N>& value, int lsb, int width, uint64_t field) {
  for (int bit = 0; bit < width; ++bit) {
    int at = lsb + bit;
    uint32_t one = 1u << (at % 32);
    if ((field >> bit) & 1u) {
      value[at / 32] |= one;
    } else {
      value[at / 32] &= ~one;
    }
  }
}

using Line = std::array<uint8_t, 64>;

template <std::size_t N>
Line get_line(const VlWide<N>& value, int index) {
  Line line;
  for (int word = 0; word < 16; ++word) {
    uint32_t bits = value[index * 16 + word];
    for (int byte = 0; byte < 4; ++byte) line[word * 4 + byte] = (bits >> (8 * byte)) & 0xff;
  }
  return line;
}

template <std::size_t N>
void set_line(VlWide<N>& value, int index, const Line& line) {
  for (int word = 0; word < 16; ++word) {
    uint32_t bits = 0;
    for (int byte = 0; byte < 4; ++byte) bits |= uint32_t(line[word * 4 + byte]) << (8 * byte);
    value[index * 16 + word] = bits;
  }
}

std::string line_hex(const Line& line) {
  std::string text;
  char byte[4];
  for (int at = 63; at >= 0; --at) {
    std::snprintf(byte, sizeof byte, "%02x", line[at]);
    text += byte;
  }
  return text;
}

// A returned credit or tracker that has come due is taken off its queue
bool take_due(std::deque<int64_t>& returns) {
  if (returns.empty() || returns.front() > int64_t(g_cycle)) return false;
  returns.pop_front();
  return true;
}

// -----------------------------------------------------------------------------
// Address map, as the interface specification gives it
// -----------------------------------------------------------------------------
int line_slice(uint64_t line) {
  if (kSlices == 1) return 0;
  return int(((line >> 0) ^ (line >> 13) ^ (line >> 23) ^ (line >> 33)) & 1);
}

struct Config {
  uint32_t timeout = 4096;
  bool map_split = false;
  int ilv_bit = 6;
  uint64_t split_page = 0;
};

int home_link(const Config& cfg, uint64_t line) {
  if (kLinks == 1) return 0;
  if (cfg.map_split) return (line >> 6) >= cfg.split_page ? 1 : 0;
  return int((line >> cfg.ilv_bit) & 1);
}

// Same-line compare hash of the link
uint32_t line_hash(uint64_t line) {
  return uint32_t((line ^ (line >> 20) ^ ((line >> 40) & 3)) & 0xfffff);
}

// Same-line key of the link, line bits 31 to 20 above the hash
uint32_t line_key(uint64_t line) {
  return uint32_t(((line >> 20) & 0xfff) << 20) | line_hash(line);
}

// Forces bit 0 so that a line belongs to the given slice
uint64_t line_for_slice(uint64_t line, int slice) {
  line &= field_mask(kLineAddrBits);
  if (kSlices == 1) return line;
  line &= ~1ull;
  if (line_slice(line) != slice) line |= 1;
  return line;
}

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t below(uint32_t limit) { return limit ? static_cast<uint32_t>(engine_() % limit) : 0; }
  bool percent(int chance) { return int(below(100)) < chance; }
  bool permille(int chance) { return int(below(1000)) < chance; }
  Line line() {
    Line value;
    for (auto& byte : value) byte = static_cast<uint8_t>(engine_());
    return value;
  }

 private:
  std::mt19937_64 engine_;
};

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

// -----------------------------------------------------------------------------
// Scenario
// -----------------------------------------------------------------------------
struct Scenario {
  std::string name;
  uint64_t requests = 6000;     // slice requests issued in total
  uint64_t max_cycles = 400000; // watchdog
  uint32_t timeout = 2000;
  int request_pct = 60;         // chance per cycle that a slice offers a request
  int read_pct = 45;
  int atomic_pct = 10;          // the rest are writes
  int hot_pct = 40;             // requests to a small set of lines
  int hot_lines = 6;
  bool unique_acct = false;
  int fill_ready_pct = 85;
  bool stream = false;          // fresh lines only, every cycle
  int reread_pct = 0;           // a write followed by a read of its line

  // Home agent
  int latency = 144;
  int jitter = 64;
  bool reorder = true;
  int err_permille = 15;
  int poison_permille = 15;
  int wrong_permille = 5;
  int lost_permille = 1;
  int late_permille = 2;
  int rd_grant = 12;
  int wr_grant = 12;
  int credit_delay = 4;         // cycles before a credit goes back, at least
  int credit_jitter = 60;       // and at most this many more
  int credit_stall_pct = 10;    // cycles in which no credit goes back
  int cmp_idle_pct = 5;         // cycles in which the home sends nothing
  uint64_t stall_start = 0;     // window in which the home answers nothing
  uint64_t stall_length = 0;
  // Windows, first cycle and end, in which no read credit goes back
  std::vector<std::pair<int64_t, int64_t>> read_credit_holds;
  uint64_t ack_delay = 40;      // cycles from LRST to LRST_ACK
  int stale_per_reset = 0;      // stale answers sent after a reset
  bool replay_reset_ack = false; // the LRST_ACK of the handshake before a reset comes again
  bool one_link = false;        // every line maps to link 0
  int edge_pct = 0;             // answers timed to reach the link about T after entry

  // Host channels: the home sends host requests, a stand-in inbound unit
  // takes them and answers
  int host_pct = 20;            // chance per cycle of a host request
  int inbound_ready_pct = 70;   // chance per cycle that the stand-in takes one
  int host_credit_delay = 3;    // cycles before the home returns an hcmp credit
  int hcmp_grant = 6;

  // Resets in mid-traffic
  int resets = 0;
  // Resets timed from the latest LRST (an offset of 0 or more) or from the
  // end of the reset before (a negative offset), in place of the ones above
  std::vector<int64_t> reset_offsets;
  uint64_t init_delay = 40;

  // Checks
  bool strict_timeout = false;  // answers inside the bound with no allowance
  uint64_t answer_allowance = 400;
  bool measure_throughput = false;
  int bogus_answers = 8;        // completions for free tags at the end
  int repeat_pct = 0;           // answers sent again in the next cycle

  // Directed sequences: the slices push the requests of a script instead of
  // random ones, and the home answers each as the script says
  std::string script;
  int rounds = 0;
};

// -----------------------------------------------------------------------------
// Request record
// -----------------------------------------------------------------------------
struct Request {
  uint64_t id = 0;
  int slice = 0;
  int link = 0;
  Kind kind = kRead;
  uint64_t line = 0;
  uint64_t mask = 0;
  Line data{};
  bool poison = false;
  int ctx = 0;
  int acct = 0;
  int mshr = 0;
  int atom_op = 0;
  bool atom_wide = false;
  int atom_offset = 0;
  uint64_t seq = 0;              // order among requests of one line

  int64_t push_cycle = -1;
  int64_t entry_cycle = -1;      // push into its slice-to-link queue
  int64_t head_cycle = -1;       // left the head of that queue, sent or aside
  int64_t send_cycle = -1;
  int tag = -1;

  // Home answer
  int64_t home_answer_cycle = -1;  // cycle the answer was at the link input
  int home_op = 0;
  Line home_data{};
  bool lost = false;

  bool done = false;
  bool abandoned = false;
  int64_t done_cycle = -1;
  int answer_status = -1;

  // Directed requests
  bool marked = false;            // writeback ahead of a far atomic
  const Request* guard = nullptr; // the marked writeback ahead of this far atomic
  int forced_op = -1;             // home answer, or -1 for a random one
  int forced_delay = 0;
  bool forced_lost = false;
  bool prompt = false;            // must be sent within a few cycles of entry
  bool entered_down = false;      // pushed while its link was down
  int64_t bound = 0;              // cycles from entry to its answer at most, if set
  // Checked against the answer bound of system-scope loads and atomics, with
  // its start moved to the departure of mover, an older request of another
  // line hash aside
  bool answer_bound = false;
  const Request* mover = nullptr;
};

// One request of a script, offered from cycle at on
struct Step {
  int64_t at = 0;
  int slice = 0;
  Kind kind = kRead;
  uint64_t line = 0;
  bool marked = false;
  int op = -1;
  int delay = 20;
  bool lost = false;
  bool prompt = false;
  int64_t bound = 0;
  bool answer_bound = false;
  bool mover = false;   // stands aside ahead of a request with answer_bound
};

int expected_status(Kind kind, int op) {
  switch (op) {
    case kMsgPoison: return kPoison;
    case kMsgErr: return kLinkErr;
    case kMsgAck: return kind == kWrite ? kOk : kLinkErr;
    case kMsgData: return kind != kWrite ? kOk : kLinkErr;
    default: return kLinkErr;
  }
}

// Slice request fields
void drive_request(Vtb_link& dut, int slice, const Request& request) {
  set_bits(dut.req_kind, slice * 2, 2, request.kind);
  set_bits(dut.req_line, slice * kLineAddrBits, kLineAddrBits, request.line);
  set_bits(dut.req_mask, slice * 64, 64, request.mask);
  set_line(dut.req_data, slice, request.data);
  set_bits(dut.req_poison, slice, 1, request.poison);
  set_bits(dut.req_ctx, slice * 4, 4, request.ctx);
  set_bits(dut.req_acct, slice * 6, 6, request.acct);
  set_bits(dut.req_mshr, slice * 7, 7, request.mshr);
  set_bits(dut.req_atom_op, slice * 4, 4, request.atom_op);
  set_bits(dut.req_atom_wide, slice, 1, request.atom_wide);
  set_bits(dut.req_atom_offset, slice * 6, 6, request.atom_offset);
}

// One completion from the home
void drive_cmp(Vtb_link& dut, int link, int op, int tag, const Line& data) {
  set_bits(dut.cmp_valid, link, 1, 1);
  set_bits(dut.cmp_op, link * 4, 4, op);
  set_bits(dut.cmp_tag, link * 8, 8, tag);
  set_line(dut.cmp_data, link, data);
}

// -----------------------------------------------------------------------------
// Test bench
// -----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const Scenario& scenario, uint64_t seed, VerilatedContext* context)
      : s_(scenario), random_(seed), host_random_(seed ^ 0x5eed0000ull), context_(context) {
    dut_ = std::make_unique<Vtb_link>(context);
#ifdef TRACE_ON
    context->traceEverOn(true);
    trace_ = std::make_unique<VerilatedFstC>();
    dut_->trace(trace_.get(), 99);
    trace_->open("link_trace.fst");
#endif
    cfg_.timeout = scenario.timeout;
    if (scenario.one_link) {
      cfg_.map_split = true;
      cfg_.split_page = field_mask(kLineAddrBits - 6);
    }
    for (int slice = 0; slice < kSlices; ++slice) {
      for (int mshr = 0; mshr < 128; ++mshr) slices_[slice].free_mshrs.push_back(mshr);
    }
    for (int acct = 0; acct < 64; ++acct) free_accts_.push_back(acct);
  }

  int run();

 private:
  // Fake slice
  struct Slice {
    Request* pending = nullptr;
    uint64_t reread_line = 0;
    bool reread_due = false;
    std::deque<int> free_mshrs;
    std::map<int, Request*> by_mshr;
    std::unordered_map<uint64_t, int> reads_in_flight;  // line -> count
    std::vector<uint64_t> hot;
    uint64_t generated = 0;
  };

  // Home agent of one socket
  struct Answer {
    int64_t due = 0;
    uint64_t order = 0;
    int op = 0;
    int tag = 0;
    Line data{};
    Request* request = nullptr;
    bool stale = false;
    bool replay = false;  // an old LRST_ACK
    bool cut_ack = false; // the LRST_ACK of a handshake that a reset cut short
  };

  struct LineState {
    Line bytes{};
    int64_t max_seq_arrived = -1;
    Request* outstanding_write = nullptr;
  };

  enum HomeState { kWaitLrst, kAckPending, kRun };

  // One host message, on either host channel
  struct HostMsg {
    int op = 0;
    int tag = 0;
    uint64_t line = 0;
    uint64_t mask = 0;
    Line data{};
    int64_t due = 0;
    bool operator==(const HostMsg& other) const {
      return op == other.op && tag == other.tag && line == other.line && mask == other.mask && data == other.data;
    }
  };

  struct Home {
    HomeState state = kWaitLrst;
    int64_t ack_due = 0;
    int cmp_credits = 0;
    int bridge_rd_credits = 0;
    int bridge_wr_credits = 0;
    std::deque<int64_t> rd_returns;
    std::deque<int64_t> wr_returns;
    std::vector<Answer> answers;
    std::unordered_map<int, Request*> tags;
    int stale_left = 0;
    bool repeat_valid = false;     // an answer to send again in this cycle
    Answer repeat;
    uint64_t repeats_sent = 0;
    bool lrst_seen = false;        // an LRST since power-up
    bool replay_pending = false;   // an old LRST_ACK still to be sent
    uint64_t cut_acks_sent = 0;
    uint64_t cut_acks_lost = 0;    // due while the bridge was in reset
    // Host channels
    int hreq_credits = 0;          // host requests the home may still send
    int hcmp_credits = 0;          // host completions the bridge may still send
    std::deque<int64_t> hcmp_returns;
    std::deque<HostMsg> hreq_in_link;   // sent, not yet at the inbound side
    std::deque<HostMsg> hcmp_pending;   // answers the stand-in will offer
    std::deque<HostMsg> hcmp_in_link;   // offered and taken, not yet on the wire
    uint64_t hreq_sent = 0;
    uint64_t hreq_taken = 0;
    uint64_t hcmp_seen = 0;
    int next_host_tag = 0;
    uint64_t drops_expected = 0;  // since the last reset
    uint64_t drops_total = 0;
    std::deque<int64_t> recent_drops;  // cycles of the last drops
    uint64_t drops_cut_by_reset = 0;   // reported only if reset came late enough
    // Measurement
    int64_t first_write = -1;
    int64_t last_write = -1;
    uint64_t write_cycles = 0;
    int64_t first_read = -1;
    int64_t last_read = -1;
    uint64_t read_cycles = 0;
    uint64_t writes_sent = 0;
    uint64_t acks_driven = 0;
    std::deque<int64_t> waiting_acks;  // acknowledgements while every tracker was busy
    std::deque<int64_t> recent_acks;   // acknowledgements of the last two cycles
  };

  // Per-link unsent requests, by line
  struct LinkBook {
    std::unordered_map<uint64_t, std::vector<Request*>> unsent_reads;
    std::unordered_map<uint64_t, std::vector<Request*>> unsent_writes;
    std::array<std::deque<Request*>, kSlices> queues;
    std::array<std::vector<Request*>, 64> writes_by_acct;
    uint64_t pushed_writes = 0;
    uint64_t sent_writes = 0;
    uint64_t err_events[8] = {};
    uint64_t status_answers[4] = {};
  };

  void tick();
  void drive();
  void sample_and_update();
  void generate(int slice);
  void generate_step(const Step& step);
  void build_script();
  bool guard_failed(const Request* guard) const;
  bool guard_ok(const Request* guard) const;
  uint64_t pick_line(int slice);
  void apply_reset(bool asserted);
  void home_receive_read(int link, int op, int tag, uint64_t line, int ctx, uint32_t data_low);
  void home_receive_write(int link);
  void drive_host(int link, bool stalled);
  void sample_host(int link);
  void home_answer(Home& home, Request* request, int tag, LineState& state);
  void take_credit(int link, bool write, int tag);
  void credit_back(int link, const char* what, int& credits, int grant);
  void count_drop(Home& home);
  Line grant_line() const;
  Answer new_answer(int op, int64_t due);
  Answer stale_reset_ack(int64_t due);
  void check_fill(int slice);
  void check_ack(int link, int acct, int status);
  void check_timeout_answer(Request* request, int status, int64_t cycle);
  Request* reassign_timeout(int link, int acct, int status);
  void check_unsent_timeout(const Request* request);
  void finish_request(Request* request, int status);
  void check_deadlines();
  void check_answer_bounds();
  void count_requests_ahead_of_writes();
  void count_atomic_write_expiry();
  void check_key_order_reads();
  bool read_credit_held() const;
  bool quiet() const;
  void report();
  LineState& line_state(uint64_t line);
  uint64_t bound_high() const {
    return uint64_t(1.25 * double(cfg_.timeout)) + 16;
  }

  Scenario s_;
  Random random_;
  Random host_random_;  // host channels, apart so that slice traffic keeps its seeds
  VerilatedContext* context_;
#ifdef TRACE_ON
  std::unique_ptr<VerilatedFstC> trace_;
#endif
  Config cfg_;
  std::unique_ptr<Vtb_link> dut_;
  std::array<Slice, kSlices> slices_;
  std::array<Home, kLinks> homes_;
  std::array<LinkBook, kLinks> books_;
  // Per link and cycle, as the home sees it: bit 0 a read could be sent (link
  // up, a read credit and a free read tracker), bit 1 the same for a write
  std::array<std::vector<uint8_t>, kLinks> open_history_;
  std::deque<std::unique_ptr<Request>> store_;
  std::deque<int> free_accts_;
  std::unordered_map<uint64_t, uint64_t> next_seq_;
  std::deque<uint32_t> stream_hashes_;
  std::unordered_map<uint32_t, int> stream_hash_count_;
  std::unordered_map<uint64_t, LineState> memory_;
  std::array<std::deque<Step>, kSlices> script_;
  std::array<Request*, kSlices> last_pushed_{};
  std::array<const Request*, kSlices> last_mover_{};
  // Per link, messages on the rd and wr channels up to and including each cycle
  std::array<std::vector<uint64_t>, kLinks> message_history_;
  int64_t home_latency_max_ = 0;  // H, from a request on the wire to its answer
  // Intake per link and answer class (fill, write answer): pushes less one
  // per cycle, summed from the last reset, and the lowest such sum
  std::array<std::array<int64_t, 2>, kLinks> intake_sum_{};
  std::array<std::array<int64_t, 2>, kLinks> intake_low_{};
  int64_t intake_most_ahead_ = 0;
  uint64_t refused_atomics_ = 0;
  uint64_t issued_ = 0;
  uint64_t next_id_ = 1;
  uint64_t answer_order_ = 0;
  bool reset_asserted_ = true;
  bool offer_now_ = false;
  int64_t init_done_at_ = -1;
  int64_t released_at_ = 0;
  int64_t last_lrst_ = -1;       // on link 0
  uint64_t resets_done_ = 0;
  uint64_t timeouts_seen_ = 0;
  uint64_t edge_answers_ = 0;    // answers in the last three cycles before T
  int64_t worst_overrun_ = INT64_MIN;
  std::array<int64_t, 3> worst_overrun_kind_{INT64_MIN, INT64_MIN, INT64_MIN};
  int64_t worst_early_ = INT64_MAX;
  uint64_t late_drops_expected_ = 0;
  uint64_t bogus_sent_ = 0;
  std::map<int, uint64_t> ack_latency_histogram_;
  int drain_phase_ = 0;
};

Bench::LineState& Bench::line_state(uint64_t line) {
  auto found = memory_.find(line);
  if (found != memory_.end()) return found->second;
  LineState& state = memory_[line];
  for (int byte = 0; byte < 64; ++byte) {
    state.bytes[byte] = static_cast<uint8_t>(mix(line * 64 + byte));
  }
  return state;
}

// -----------------------------------------------------------------------------
// Fake slices
// -----------------------------------------------------------------------------
uint64_t Bench::pick_line(int slice) {
  Slice& fake = slices_[slice];
  if (fake.reread_due) {
    fake.reread_due = false;
    return fake.reread_line;
  }
  if (s_.stream) {
    // Fresh lines spread over both sockets, whose hashes differ from those of
    // the last 4096, so that no stream request waits for the same-line rule
    uint64_t line = 0;
    do {
      line = line_for_slice(random_.next() & 0xffffffffffull, slice);
    } while (stream_hash_count_[line_hash(line)] != 0);
    stream_hashes_.push_back(line_hash(line));
    stream_hash_count_[line_hash(line)]++;
    if (stream_hashes_.size() > 4096) {
      if (--stream_hash_count_[stream_hashes_.front()] == 0) stream_hash_count_.erase(stream_hashes_.front());
      stream_hashes_.pop_front();
    }
    return line;
  }
  if (fake.hot.empty()) {
    for (int index = 0; index < s_.hot_lines; ++index) {
      fake.hot.push_back(line_for_slice(0x100000ull + random_.below(4096) * 2, slice));
    }
  }
  // One hot line is replaced every 100 requests, so that a line held by a
  // lost answer does not stall the slice for the rest of the test
  if (++fake.generated % 100 == 0) {
    fake.hot[random_.below(fake.hot.size())] = line_for_slice(0x100000ull + random_.below(4096) * 2, slice);
  }
  if (random_.percent(s_.hot_pct)) return fake.hot[random_.below(fake.hot.size())];
  return line_for_slice(random_.next() & 0x3fffffffffull, slice);
}

void Bench::generate(int slice) {
  Slice& fake = slices_[slice];
  auto request = std::make_unique<Request>();
  request->id = next_id_++;
  request->slice = slice;
  request->line = pick_line(slice);
  request->link = home_link(cfg_, request->line);
  uint32_t roll = random_.below(100);
  bool reread = fake.reread_line == request->line && s_.reread_pct;
  request->kind = int(roll) < s_.read_pct ? kRead
                  : int(roll) < s_.read_pct + s_.atomic_pct ? kAtomic
                                                             : kWrite;
  if (reread) request->kind = kRead;
  request->ctx = int(random_.below(16));
  request->data = random_.line();

  // A read or far atomic needs an MSHR, and the slice keeps one per line
  if (request->kind != kWrite) {
    if (fake.free_mshrs.empty() || fake.reads_in_flight[request->line] != 0) {
      if (s_.read_pct == 100) return;
      request->kind = kWrite;
    } else {
      request->mshr = fake.free_mshrs.front();
      fake.free_mshrs.pop_front();
      fake.reads_in_flight[request->line]++;
      fake.by_mshr[request->mshr] = request.get();
    }
  }
  if (request->kind == kWrite) {
    if (s_.unique_acct) {
      if (free_accts_.empty()) return;
      request->acct = free_accts_.front();
      free_accts_.pop_front();
    } else {
      request->acct = int(random_.below(64));
    }
    request->mask = random_.next() | 1;
    request->poison = random_.percent(5);
  }
  if (request->kind == kAtomic) {
    request->atom_op = 1 + int(random_.below(10));
    request->atom_wide = random_.percent(50);
    int size = request->atom_wide ? 8 : 4;
    int slots = (request->atom_op == 10 ? 64 / (2 * size) : 64 / size);
    request->atom_offset = int(random_.below(slots)) * size * (request->atom_op == 10 ? 2 : 1);
    request->mask = field_mask(size) << request->atom_offset;
  }
  if (request->kind == kRead) request->mask = ~0ull;
  request->seq = next_seq_[request->line]++;
  fake.reread_line = 0;
  if (request->kind == kWrite && random_.percent(s_.reread_pct)) {
    fake.reread_line = request->line;
    fake.reread_due = true;
  }
  fake.pending = request.get();
  store_.push_back(std::move(request));
}

// -----------------------------------------------------------------------------
// Directed scripts
// -----------------------------------------------------------------------------
// A marked writeback has failed for its far atomic once the home answered
// it in time with anything but ACK, it was lost, or it can only have expired
bool Bench::guard_failed(const Request* guard) const {
  if (guard->done && !guard->abandoned) return guard->answer_status != kOk;
  if (guard->lost || guard->forced_lost) return true;
  const int64_t timeout = int64_t(cfg_.timeout);
  if (guard->home_answer_cycle >= 0 && guard->home_answer_cycle < guard->entry_cycle + timeout) {
    return guard->home_op != kMsgAck;
  }
  return guard->entry_cycle >= 0 && int64_t(g_cycle) >= guard->entry_cycle + int64_t(bound_high());
}

// Acknowledged in time: its far atomic must be sent
bool Bench::guard_ok(const Request* guard) const {
  if (guard->done && !guard->abandoned) return guard->answer_status == kOk;
  const int64_t timeout = int64_t(cfg_.timeout);
  return guard->home_answer_cycle >= 0 && guard->home_answer_cycle < guard->entry_cycle + timeout
         && guard->home_op == kMsgAck;
}

void Bench::generate_step(const Step& step) {
  Slice& fake = slices_[step.slice];
  auto request = std::make_unique<Request>();
  request->id = next_id_++;
  request->slice = step.slice;
  request->line = step.line;
  request->link = home_link(cfg_, request->line);
  request->kind = step.kind;
  request->ctx = int(random_.below(16));
  request->data = random_.line();
  request->forced_op = step.op;
  request->forced_delay = step.delay;
  request->forced_lost = step.lost;
  request->prompt = step.prompt;
  request->bound = step.bound;
  if (step.mover) last_mover_[step.slice] = request.get();
  if (step.answer_bound) {
    request->answer_bound = true;
    request->mover = last_mover_[step.slice];
    last_mover_[step.slice] = nullptr;
  }
  if (request->kind != kWrite) {
    if (fake.free_mshrs.empty()) {
      fail("script: slice %d has no MSHR free", step.slice);
      return;
    }
    request->mshr = fake.free_mshrs.front();
    fake.free_mshrs.pop_front();
    fake.reads_in_flight[request->line]++;
    fake.by_mshr[request->mshr] = request.get();
  }
  if (request->kind == kWrite) {
    if (s_.unique_acct) {
      request->acct = free_accts_.front();
      free_accts_.pop_front();
    } else {
      request->acct = int(random_.below(64));
    }
    request->mask = random_.next() | 1;
    if (step.marked) {
      // A marked writeback carries the op of the far atomic behind it
      request->marked = true;
      request->atom_op = 1;
    }
  } else if (request->kind == kAtomic) {
    request->atom_op = 1;
    request->atom_wide = false;
    request->atom_offset = 4 * int(random_.below(16));
    request->mask = field_mask(4) << request->atom_offset;
    const Request* before = last_pushed_[step.slice];
    if (before && before->marked && before->line == request->line) {
      request->guard = before;
    }
  } else {
    request->mask = ~0ull;
  }
  request->seq = next_seq_[request->line]++;
  fake.pending = request.get();
  store_.push_back(std::move(request));
}

void Bench::build_script() {
  const int64_t start = 600;
  auto add = [&](int64_t at, int slice, Kind kind, uint64_t line, int op, int delay) -> Step& {
    Step step;
    step.at = at;
    step.slice = slice;
    step.kind = kind;
    step.line = line_for_slice(line, slice);
    step.op = op;
    step.delay = delay;
    script_[slice].push_back(step);
    return script_[slice].back();
  };
  const std::string& name = s_.script;
  for (int round = 0; round < s_.rounds; ++round) {
    const uint64_t line = 0x300000ull + uint64_t(round) * 16;
    if (name == "aside_ack_sweep") {
      // The aside head waits on a write and a second request of its line
      // stands aside into the empty rows, while the write's ACK moves from
      // well before to well after that cycle
      const int64_t at = start + round * 300;
      add(at, 0, kWrite, line, kMsgAck, 10 + round % 20);
      add(at + 1, 0, kRead, line, kMsgData, 20);
      add(at + 12, 0, kWrite, line, kMsgAck, 20);
      add(at + 13, 0, kRead, line + 2, kMsgData, 20).prompt = true;
    } else if (name == "aside_fence_race") {
      // A far atomic of the line is outstanding, and a marked writeback waits
      // aside for it. Its far atomic reaches the head from one cycle after
      // the writeback to well after the writeback leaves the aside head.
      // Even rounds answer the writeback ERR, odd ones ACK.
      const int64_t at = start + round * 300;
      const int gap = 1 + (round / 2) % 24;
      add(at, 0, kAtomic, line, kMsgData, 12);
      add(at + 4, 0, kWrite, line, round % 2 ? kMsgAck : kMsgErr, 20).marked = true;
      add(at + 4 + gap, 0, kAtomic, line, kMsgData, 20);
    } else if (name == "aside_fence_tick") {
      // A marked writeback and its far atomic pushed on both sides of an age
      // tick (every 16 cycles at T = 256), behind a far atomic whose answer
      // comes after the writeback's expiry and before the atomic's
      const int64_t at = start + round * 1201;
      add(at, 0, kAtomic, line, kMsgData, 250 + 2 * ((round * 7) % 16));
      add(at + 2, 0, kWrite, line, kMsgAck, 20).marked = true;
      add(at + 3, 0, kAtomic, line, kMsgData, 20);
    } else if (name == "aside_fence_once") {
      // A far atomic refused after its failed writeback, then far atomics of
      // the same line and of a colliding line, which must be sent. Odd
      // rounds send the writeback from the aside head.
      const int64_t at = start + round * 400;
      const uint64_t twin = line ^ (2ull << 20) ^ 2;
      if (round % 2) add(at - 4, 0, kWrite, line, kMsgAck, 30);
      add(at, 0, kWrite, line, kMsgErr, 20).marked = true;
      add(at + 1, 0, kAtomic, line, kMsgData, 20);
      add(at + 150, 0, kAtomic, line, kMsgData, 20);
      add(at + 151, 0, kAtomic, twin, kMsgData, 20);
    } else if (name == "aside_fence_pair") {
      // A marked writeback expires aside behind a far atomic of its line,
      // while a marked writeback of another line reaches the head and is
      // sent from there, in the same cycle in one of the rounds. The first
      // writeback's atomic waits three ticks behind it and its line frees
      // before that atomic expires, so it must still be refused.
      const int64_t at = start + round * 1000;
      const uint64_t other = line + 2;
      add(at, 0, kAtomic, line, kMsgData, 290);
      add(at + 2, 0, kWrite, line, kMsgAck, 20).marked = true;
      add(at + 50, 0, kAtomic, line, kMsgData, 20);
      add(at + 244 + round, 0, kWrite, other, kMsgAck, 20).marked = true;
      add(at + 245 + round, 0, kAtomic, other, kMsgData, 20);
    } else if (name == "aside_full" || name == "aside_reset") {
      // Four lines of distinct hashes hold their writes on the wire, 40
      // requests to them fill the aside (32 rows), and a fifth hash then
      // waits at the head. Lines with nothing outstanding pass while there
      // is room aside.
      const int64_t at = start + round * 2000;
      const int delay = name == "aside_full" ? 700 : 900;
      for (int slice = 0; slice < kSlices; ++slice) {
        for (int held = 0; held < 5; ++held) {
          add(at + held, slice, kWrite, line + uint64_t(held) * 2, kMsgAck, delay);
        }
        for (int index = 0; index < 40; ++index) {
          Kind kind = index % 3 == 2 ? kWrite : kRead;
          add(at + 8 + index, slice, kind, line + uint64_t(index % 4) * 2, kind == kRead ? kMsgData : kMsgAck, 20);
          if (index < 24 && index % 4 == 0) {
            add(at + 8 + index, slice, kRead, line + 0x80 + uint64_t(index) * 2, kMsgData, 20).prompt = true;
          }
        }
        add(at + 60, slice, kRead, line + 8, kMsgData, 20);
        for (int index = 0; index < 8; ++index) {
          add(at + 61 + index, slice, kRead, line + 0x100 + uint64_t(index) * 2, kMsgData, 20);
        }
      }
    } else if (name == "aside_chains") {
      // Far atomic chains of 1 to 4 on four lines, the second atomics pushed
      // out of line order. Each atomic waits only for its own line's
      // atomics, one round trip each, also when a chain of another line is
      // aside ahead of it.
      const int64_t at = start + round * 1500;
      const int order[10][2] = {{0, 1}, {1, 1}, {2, 1}, {3, 1}, {2, 2}, {1, 2}, {2, 3}, {3, 2}, {3, 3}, {3, 4}};
      for (int index = 0; index < 10; ++index) {
        const int chain = (order[index][0] + round) % 4;
        const int position = order[index][1];
        add(at + index, 0, kAtomic, line + uint64_t(chain) * 2, kMsgData, 144).bound = position * (144 + 24) + 16;
      }
    } else if (name.rfind("aside_write_expiry", 0) == 0) {
      // One to 31 writes wait aside on slice 0 behind a write of their line
      // that is answered only after it has expired, and expire there, while
      // younger requests expire in the same few ticks: reads of other lines
      // held at the head of slice 0 for want of a read credit, whose
      // discards take the slice's discard slot, or writes of other lines
      // sent on the wire and answered after they expire, whose timeouts take
      // the write answer path. Four forms put those writes on slice 1, one
      // of them with the reads on slice 0 as well, one at T = 256 with 120
      // writes, and one with a write that expires at the slice head rather
      // than aside. The phase of the round against the age tick and the gap
      // between the aside writes and the requests behind them vary.
      const bool slow = name == "aside_write_expiry_other_slow";
      const int late = int(bound_high()) + 54;
      const int64_t at = start + round * (slow ? 1600 : 400) + round % 16;
      const int writes_list[6] = {1, 2, 4, 8, 16, 31};
      const int writes = writes_list[round % 6];
      const int gap = (round / 6) % 3;
      const bool reads_behind = name == "aside_write_expiry" || name == "aside_write_expiry_both";
      const int writes_slice = name == "aside_write_expiry_writes" ? 0 : name == "aside_write_expiry" ? -1 : 1;
      const int writes_behind = slow ? 120 : 40;
      if (reads_behind) {
        s_.read_credit_holds.push_back({at - 1, at + 240});
        for (int index = 0; index < s_.rd_grant; ++index) {
          add(at + index, 0, kRead, line + 0x2000 + uint64_t(index) * 2, kMsgData, 20);
        }
      }
      const int64_t first = at + (reads_behind ? s_.rd_grant : 0);
      add(first, 0, kWrite, line, kMsgAck, 2 * int(cfg_.timeout) + 64);
      if (name == "aside_write_expiry_head") {
        // Two writes of the line aside keep a write of a second held line at
        // the slice head, where it expires
        add(first, 0, kWrite, line + 0x40, kMsgAck, 2 * int(cfg_.timeout) + 64);
        add(first, 0, kWrite, line, kMsgAck, 20);
        add(first, 0, kWrite, line, kMsgAck, 20);
        add(first, 0, kWrite, line + 0x40, kMsgAck, 20);
      }
      for (int index = 0; index < writes && name != "aside_write_expiry_head"; ++index) {
        add(first + 1 + index, 0, kWrite, line, kMsgAck, 20);
      }
      for (int index = 0; index < 40 && reads_behind; ++index) {
        add(first + 1 + writes + gap + index, 0, kRead, line + 0x1000 + uint64_t(index) * 2, kMsgData, 20);
      }
      if (writes_slice >= 0 && writes_slice < kSlices) {
        const int64_t behind = writes_slice == 0 ? first + 1 + writes + gap : first;
        for (int index = 0; index < writes_behind; ++index) {
          add(behind + index, writes_slice, kWrite, line + 0x3000 + uint64_t(index) * 2, kMsgAck, late);
        }
      }
    } else if (name == "aside_bound_writes") {
      // A load or far atomic behind 1 to 32 writes and far atomics of its
      // line, the first on the wire and the rest aside, so j runs from 2 to
      // 33. Every home answer takes the same time.
      const int64_t at = start + round * 2400;
      const int ahead = 1 + round;
      for (int slice = 0; slice < kSlices; ++slice) {
        for (int index = 0; index < ahead; ++index) {
          const Kind kind = index % 3 == 2 ? kAtomic : kWrite;
          add(at + index, slice, kind, line, kind == kWrite ? kMsgAck : kMsgData, s_.latency);
        }
        add(at + ahead, slice, round % 2 ? kAtomic : kRead, line, kMsgData, s_.latency).answer_bound = true;
      }
    } else if (name == "aside_bound_behind") {
      // Requests of one or two other line hashes stand aside ahead of the
      // writes of a line, mixed with them, 31 requests aside in all, and a
      // load or far atomic of the line stands aside as the 32nd. Its start
      // moves to the departure of the last request of another hash, and j
      // counts the writes of its line still unanswered then.
      const int64_t at = start + round * 3000;
      const int others_list[7] = {1, 2, 4, 8, 16, 24, 29};
      const uint64_t other = line + 0x40;
      const uint64_t third = line + 0x80;
      const bool with_third = round % 2;
      const int others = std::min(others_list[round % 7], 29 - int(with_third));
      const int own = 31 - others - int(with_third);
      for (int slice = 0; slice < kSlices; ++slice) {
        int64_t cycle = at;
        add(cycle++, slice, kWrite, other, kMsgAck, s_.latency);
        if (with_third) add(cycle++, slice, kWrite, third, kMsgAck, s_.latency);
        add(cycle++, slice, kWrite, line, kMsgAck, s_.latency);
        add(cycle++, slice, kRead, other, kMsgData, s_.latency).mover = true;
        if (with_third) add(cycle++, slice, kAtomic, third, kMsgData, s_.latency).mover = true;
        add(cycle++, slice, kWrite, line, kMsgAck, s_.latency);
        int others_left = others - 1;
        int own_left = own - 1;
        for (int index = 0; others_left > 0 || own_left > 0; ++index) {
          if (others_left > 0) {
            const Kind kind = index % 3 == 1 ? kWrite : kRead;
            add(cycle++, slice, kind, other, kind == kWrite ? kMsgAck : kMsgData, s_.latency).mover = true;
            others_left--;
          }
          if (own_left > 0) {
            const Kind kind = index % 4 == 3 ? kAtomic : kWrite;
            add(cycle++, slice, kind, line, kind == kWrite ? kMsgAck : kMsgData, s_.latency);
            own_left--;
          }
        }
        add(cycle, slice, round % 4 < 2 ? kRead : kAtomic, line, kMsgData, s_.latency).answer_bound = true;
      }
    } else if (name == "aside_other_writes") {
      if (kSlices < 2) {
        fail("script %s needs two slices", name.c_str());
        return;
      }
      // One slice holds a far atomic, or a write with a load behind it,
      // aside behind a write of its line. The other slice then pushes 2 to 9
      // writes of lines that share that line key, which must wait there
      // until the checked request has left, while the first slice's own head
      // sends a write of a fresh line every 12 cycles. None of the other
      // slice's writes counts in j, since all are younger. Each slice takes
      // both parts in turn.
      const int64_t at = start + round * 1200;
      const int slice = (round / 2) % 2;
      const uint64_t own = line_for_slice(line, slice);
      const bool load = round % 2;
      const int others = 2 + (round / 4) % 8;
      add(at, slice, kWrite, own, kMsgAck, s_.latency);
      if (load) {
        add(at + 1, slice, kWrite, own, kMsgAck, s_.latency);
        add(at + 2, slice, kRead, own, kMsgData, s_.latency).answer_bound = true;
      } else {
        add(at + 1, slice, kAtomic, own, kMsgData, s_.latency).answer_bound = true;
      }
      for (int index = 0; index < others; ++index) {
        // Bits 0 and 40 cancel in the hash and flip the slice, and bits k
        // and k + 20 cancel for k from 12 to 19, all outside the key's
        // upper bits 31 to 20
        const int bit = 11 + index;
        const uint64_t twin = own ^ 1 ^ (1ull << 40) ^ (index ? (1ull << bit) ^ (1ull << (bit + 20)) : 0);
        if (line_key(twin) != line_key(own) || twin == own || line_slice(twin) != 1 - slice) {
          fail("script: line %011" PRIx64 " does not share the key of %011" PRIx64 " on the other slice", twin, own);
        }
        add(at + 4 + index, 1 - slice, kWrite, twin, kMsgAck, s_.latency);
      }
      for (int index = 0; index < 60; ++index) {
        add(at + 6 + 12 * index, slice, kWrite, own + 0x1000 + uint64_t(index) * 2, kMsgAck, s_.latency);
      }
    } else if (name == "key_twin_writes") {
      if (kSlices < 2) {
        fail("script %s needs two slices", name.c_str());
        return;
      }
      // One slice keeps a chain of 2 to 6 far atomics of one line aside, each
      // waiting a round trip for the one before. The other slice then pushes
      // a write of a line with the same hash but another key, and eight
      // writes of fresh lines behind it. None of them has anything to wait
      // for, so each must leave within a few cycles, also while the older
      // atomics of its hash wait at the other slice's aside head.
      const int64_t at = start + round * 1200;
      const int slice = round % 2;
      const uint64_t own = line_for_slice(line, slice);
      const int chain = 2 + (round / 2) % 5;
      for (int index = 0; index < chain; ++index) {
        add(at + index, slice, kAtomic, own, kMsgData, s_.latency);
      }
      // Bits 0 and 20 cancel in the hash, and bit 20 is a key bit
      const uint64_t twin = own ^ 1 ^ (1ull << 20);
      if (line_hash(twin) != line_hash(own) || line_slice(twin) != 1 - slice) {
        fail("script: line %011" PRIx64 " is not a twin of %011" PRIx64 " on the other slice", twin, own);
      }
      add(at + chain + 4, 1 - slice, kWrite, twin, kMsgAck, s_.latency).prompt = true;
      for (int index = 0; index < 8; ++index) {
        add(at + chain + 5 + index, 1 - slice, kWrite, own + 0x1000 + uint64_t(index) * 2, kMsgAck, s_.latency).prompt =
            true;
      }
    } else if (name == "key_order_reads") {
      if (kSlices < 2) {
        fail("script %s needs two slices", name.c_str());
        return;
      }
      // The bridge holds one read credit, which a read of a fresh line takes
      // and the home keeps for 300 cycles, so a read of a key L waits at the
      // front of one slice. In the first two forms it waits at its slice
      // head. In the others it stands aside behind a write of L, which is
      // answered after about 40 cycles. A write or far atomic of the key in
      // the other slice arrives later and must not be sent before the read.
      // It reaches its slice head free to go in the first and third forms,
      // and in the others it stands aside behind a write of a line with the
      // same hash and another key, and is free to go once that write is
      // answered.
      const int64_t at = start + round * 600;
      const int form = round % 4;
      const int slice = (round / 4) % 2;
      const Kind kind = (round / 8) % 2 ? kAtomic : kWrite;
      const int gap = 3 + 29 * ((round / 16) % 2) + (form >= 2 ? 60 : 0);
      const uint64_t own = line_for_slice(line, slice);
      // Bits 0 and 40 cancel in the hash and flip the slice, and bits 2 and
      // 22 cancel in the hash but change the key
      const uint64_t twin = own ^ 1 ^ (1ull << 40);
      const uint64_t cousin = own ^ 4 ^ (1ull << 22);
      if (line_key(twin) != line_key(own) || line_slice(twin) != 1 - slice || line_hash(cousin) != line_hash(own)
          || line_key(cousin) == line_key(own) || line_slice(cousin) != slice) {
        fail("script: lines %011" PRIx64 " and %011" PRIx64 " are not the twin and cousin of %011" PRIx64, twin, cousin,
             own);
      }
      s_.read_credit_holds.push_back({at - 1, at + 300});
      add(at, 1 - slice, kRead, line_for_slice(line + 0x1000, 1 - slice), kMsgData, s_.latency);
      if (form >= 2) add(at + 1, 1 - slice, kWrite, twin, kMsgAck, s_.latency);
      add(at + 2, 1 - slice, kRead, twin, kMsgData, s_.latency);
      if (form % 2) {
        add(at + 2, slice, kWrite, cousin, kMsgAck, 100);
        add(at + 3, slice, kWrite, cousin, kMsgAck, s_.latency);
      }
      add(at + 2 + gap, slice, kind, own, kind == kWrite ? kMsgAck : kMsgData, s_.latency);
    } else if (name == "atomic_write_expiry") {
      if (kSlices < 2) {
        fail("script %s needs two slices", name.c_str());
        return;
      }
      // Slice 0 offers far atomics and slice 1 writes, each one per cycle
      // for 16 to 48 cycles, all to fresh lines. Both count against the
      // intake of write answers, so the crossbar lets them in at about one
      // per cycle together. Every one is sent and answered only after it has
      // expired, so both kinds expire on the wire in the same ticks.
      const int64_t at = start + round * 600 + round % 16;
      const int counts[5] = {16, 24, 32, 40, 48};
      const int count = counts[round % 5];
      const int late = 2 * int(cfg_.timeout) + 64;
      for (int index = 0; index < count; ++index) {
        add(at + index, 0, kAtomic, line + 0x100 + uint64_t(index) * 2, kMsgData, late);
        add(at + index, 1, kWrite, line + 0x800 + uint64_t(index) * 2, kMsgAck, late);
      }
    } else if (name == "aside_expiry") {
      // Four lines whose writes the home never answers, and a read of one of
      // them every cycle, so that every read waits aside and expires there,
      // at the smallest timeout
      const int64_t at = start + round * 1500;
      for (int slice = 0; slice < kSlices; ++slice) {
        for (int held = 0; held < 4; ++held) {
          add(at + held, slice, kWrite, line + uint64_t(held) * 2, -1, 0).lost = true;
        }
        for (int index = 0; index < 100; ++index) {
          add(at + 6 + index, slice, kRead, line + uint64_t(index % 4) * 2, kMsgData, 20);
        }
      }
    }
  }
  s_.requests = 0;
  for (auto& steps : script_) s_.requests += steps.size();
}

// -----------------------------------------------------------------------------
// Drive inputs
// -----------------------------------------------------------------------------
void Bench::drive() {
  Vtb_link& dut = *dut_;
  dut.rst_n = reset_asserted_ ? 0 : 1;
  dut.init_done = (!reset_asserted_ && init_done_at_ >= 0 && int64_t(g_cycle) >= init_done_at_);
  dut.cfg_timeout = cfg_.timeout;
  dut.cfg_map_split = cfg_.map_split;
  dut.cfg_ilv_bit = cfg_.ilv_bit;
  dut.cfg_split_page = cfg_.split_page;

  // Slices
  for (int slice = 0; slice < kSlices; ++slice) {
    Slice& fake = slices_[slice];
    if (!s_.script.empty()) {
      auto& steps = script_[slice];
      // With a counter per write, a write waits for a free counter
      const bool counter_free = !s_.unique_acct || steps.empty() || steps.front().kind != kWrite
                                || !free_accts_.empty();
      if (!fake.pending && !reset_asserted_ && init_done_at_ >= 0 && !steps.empty()
          && steps.front().at <= int64_t(g_cycle) && counter_free) {
        generate_step(steps.front());
        steps.pop_front();
      }
    } else {
      bool offer = issued_ < s_.requests && !reset_asserted_ && drain_phase_ == 0
                   && (s_.stream || offer_now_ || random_.percent(s_.request_pct));
      if (!fake.pending && offer) generate(slice);
    }
    Request* request = fake.pending;
    set_bits(dut.req_valid, slice, 1, request != nullptr);
    if (request) drive_request(dut, slice, *request);
  }
  if (!reset_asserted_) offer_now_ = false;
  for (int slice = 0; slice < kSlices; ++slice) {
    set_bits(dut.fill_ready, slice, 1, random_.percent(s_.fill_ready_pct));
  }

  // Home agents
  for (int link = 0; link < kLinks; ++link) {
    Home& home = homes_[link];
    set_bits(dut.cmp_valid, link, 1, 0);
    set_bits(dut.rd_credit, link, 1, 0);
    set_bits(dut.wr_credit, link, 1, 0);
    set_bits(dut.hreq_valid, link, 1, 0);
    set_bits(dut.hcmp_credit, link, 1, 0);
    set_bits(dut.inb_hreq_ready, link, 1, 0);
    set_bits(dut.inb_hcmp_valid, link, 1, 0);
    if (reset_asserted_) {
      // An old LRST_ACK that comes due now meets the bridge in reset
      auto lost = std::remove_if(home.answers.begin(), home.answers.end(), [](const Answer& answer) {
        return answer.cut_ack && answer.due <= int64_t(g_cycle);
      });
      home.cut_acks_lost += uint64_t(home.answers.end() - lost);
      home.answers.erase(lost, home.answers.end());
      continue;
    }

    bool stalled = g_cycle >= s_.stall_start && g_cycle < s_.stall_start + s_.stall_length;
    bool credit_now = !random_.percent(s_.credit_stall_pct) && !stalled;
    if (home.state == kRun && credit_now && !read_credit_held() && take_due(home.rd_returns)) {
      home.bridge_rd_credits++;
      set_bits(dut.rd_credit, link, 1, 1);
    }
    if (home.state == kRun && credit_now && take_due(home.wr_returns)) {
      home.bridge_wr_credits++;
      set_bits(dut.wr_credit, link, 1, 1);
    }

    // Link reset acknowledgement, once the stale answers are out
    drive_host(link, stalled);

    // The acknowledgement of a handshake cut short by a reset leaves when it
    // is due, as the answer bound requires
    auto cut = std::find_if(home.answers.begin(), home.answers.end(), [](const Answer& answer) {
      return answer.cut_ack && answer.due <= int64_t(g_cycle);
    });
    if (cut != home.answers.end()) {
      drive_cmp(dut, link, kMsgLrstAck, 0, cut->data);
      home.answers.erase(cut);
      home.cut_acks_sent++;
      count_drop(home);
      continue;
    }

    if (home.state == kAckPending && int64_t(g_cycle) >= home.ack_due && home.stale_left == 0
        && !home.replay_pending) {
      drive_cmp(dut, link, kMsgLrstAck, 0, grant_line());
      home.hcmp_credits = s_.hcmp_grant;
      home.hcmp_returns.clear();
      home.state = kRun;
      home.bridge_rd_credits = s_.rd_grant;
      home.bridge_wr_credits = s_.wr_grant;
      home.rd_returns.clear();
      home.wr_returns.clear();
      // Everything older than the reset is finished or discarded
      home.answers.erase(std::remove_if(home.answers.begin(), home.answers.end(),
                                        [](const Answer& answer) { return answer.stale; }),
                         home.answers.end());
      for (auto& entry : memory_) {
        if (entry.second.outstanding_write && entry.second.outstanding_write->link == link) {
          entry.second.outstanding_write = nullptr;
        }
      }
      continue;
    }

    // A repeat goes out in the cycle after its answer, or not at all. A read
    // tracker is free by then and a write tracker is being freed by the
    // first answer's lookup, so the repeat is a completion to a free tag.
    if (home.repeat_valid) {
      home.repeat_valid = false;
      if (home.state == kRun && home.cmp_credits > 0) {
        drive_cmp(dut, link, home.repeat.op, home.repeat.tag, home.repeat.data);
        home.cmp_credits--;
        home.repeats_sent++;
        continue;
      }
    }

    if (stalled || random_.percent(s_.cmp_idle_pct)) continue;

    // One answer per cycle: stale ones need no credit and are dropped
    int pick = -1;
    std::vector<int> due;
    for (int index = 0; index < int(home.answers.size()); ++index) {
      const Answer& answer = home.answers[index];
      if (answer.due > int64_t(g_cycle)) continue;
      if (!answer.stale && (home.state != kRun || home.cmp_credits == 0)) continue;
      due.push_back(index);
    }
    if (due.empty()) continue;
    if (s_.reorder) {
      pick = due[random_.below(due.size())];
    } else {
      pick = due[0];
      for (int index : due) {
        const Answer& a = home.answers[index];
        const Answer& b = home.answers[pick];
        if (a.due < b.due || (a.due == b.due && a.order < b.order)) pick = index;
      }
    }
    Answer answer = home.answers[pick];
    home.answers.erase(home.answers.begin() + pick);
    drive_cmp(dut, link, answer.op, answer.tag, answer.data);
    if (answer.stale) {
      if (answer.replay) home.replay_pending = false;
      if (home.stale_left > 0) home.stale_left--;
      count_drop(home);
      continue;
    }
    home.cmp_credits--;
    if (answer.request) {
      Request* request = answer.request;
      request->home_answer_cycle = int64_t(g_cycle);
      home_latency_max_ = std::max(home_latency_max_, int64_t(g_cycle) - request->send_cycle);
      int64_t before_timeout = request->entry_cycle + int64_t(cfg_.timeout) - int64_t(g_cycle);
      if (before_timeout >= 1 && before_timeout <= 3) edge_answers_++;
      home.tags.erase(answer.tag);
      LineState& state = line_state(request->line);
      if (state.outstanding_write == request) state.outstanding_write = nullptr;
      if (answer.op == kMsgAck) {
        home.acks_driven++;
        // Every write tracker busy and a write waiting: time the next write
        // The write on the wire in this cycle already holds its tracker, and
        // writes that are in a queue of this link for two cycles are at its
        // head by the time the freed tracker can be taken
        uint64_t on_wire = get_bits(dut.wr_valid, link, 1);
        uint64_t in_flight = home.writes_sent + on_wire - (home.acks_driven - 1);
        // The trackers of the last two acknowledgements are still on their
        // way back to the free list, and count as busy here
        while (!home.recent_acks.empty() && home.recent_acks.front() + 2 < int64_t(g_cycle)) {
          home.recent_acks.pop_front();
        }
        in_flight += home.recent_acks.size();
        home.recent_acks.push_back(int64_t(g_cycle));
        // A head that leaves in this cycle is the write on the wire
        uint64_t waiting = 0;
        for (int slice = 0; slice < kSlices; ++slice) {
          const auto& queue = books_[link].queues[slice];
          size_t first = get_bits(dut.head_ready, link * kSlices + slice, 1) ? 1 : 0;
          for (size_t index = first; index < queue.size(); ++index) {
            const Request* queued = queue[index];
            waiting += queued->kind != kRead && queued->push_cycle + 2 <= int64_t(g_cycle);
          }
        }
        if (s_.measure_throughput && in_flight == kTrackers && waiting > home.waiting_acks.size()
            && home.bridge_wr_credits > int(home.waiting_acks.size())) {
          home.waiting_acks.push_back(int64_t(g_cycle));
        }
      }
      if (request->done && request->answer_status == kTimeout) late_drops_expected_++;
      if (s_.repeat_pct > 0 && random_.percent(s_.repeat_pct)) {
        home.repeat = answer;
        home.repeat_valid = true;
      }
    } else {
      bogus_sent_++;
    }
  }
}

// -----------------------------------------------------------------------------
// Host channels
// -----------------------------------------------------------------------------
// The home sends host requests under the bridge's grant from the cycle after
// its LRST_ACK, and returns hcmp credits. The stand-in inbound unit takes
// requests at random and offers one answer per request after a delay.
void Bench::drive_host(int link, bool stalled) {
  Vtb_link& dut = *dut_;
  Home& home = homes_[link];
  Random& random = host_random_;
  if (home.state == kRun && !stalled && drain_phase_ == 0 && home.hreq_credits > 0
      && random.percent(s_.host_pct)) {
    HostMsg message;
    message.op = random.percent(50) ? kMsgHrd : kMsgHwr;
    message.tag = home.next_host_tag;
    home.next_host_tag = (home.next_host_tag + 1) & 0xff;
    message.line = random.next() & field_mask(kLineAddrBits);
    if (message.op == kMsgHwr) {
      message.mask = random.next();
      message.data = random.line();
    }
    set_bits(dut.hreq_valid, link, 1, 1);
    set_bits(dut.hreq_op, link * 4, 4, message.op);
    set_bits(dut.hreq_tag, link * 8, 8, message.tag);
    set_bits(dut.hreq_line, link * kLineAddrBits, kLineAddrBits, message.line);
    set_bits(dut.hreq_mask, link * 64, 64, message.mask);
    set_line(dut.hreq_data, link, message.data);
    home.hreq_credits--;
    home.hreq_in_link.push_back(message);
    home.hreq_sent++;
  }
  if (home.state == kRun && take_due(home.hcmp_returns)) {
    home.hcmp_credits++;
    set_bits(dut.hcmp_credit, link, 1, 1);
  }

  set_bits(dut.inb_hreq_ready, link, 1, random.percent(s_.inbound_ready_pct));
  bool offer = !home.hcmp_pending.empty() && home.hcmp_pending.front().due <= int64_t(g_cycle);
  set_bits(dut.inb_hcmp_valid, link, 1, offer);
  if (offer) {
    const HostMsg& answer = home.hcmp_pending.front();
    set_bits(dut.inb_hcmp_op, link * 4, 4, answer.op);
    set_bits(dut.inb_hcmp_tag, link * 8, 8, answer.tag);
    set_bits(dut.inb_hcmp_mask, link * 64, 64, answer.mask);
    set_line(dut.inb_hcmp_data, link, answer.data);
  }
}

// Host requests reach the inbound side intact and in order, and host answers
// reach the wire intact, in order and within the hcmp credits
void Bench::sample_host(int link) {
  Vtb_link& dut = *dut_;
  Home& home = homes_[link];
  if (get_bits(dut.inb_hreq_valid, link, 1) && get_bits(dut.inb_hreq_ready, link, 1)) {
    HostMsg seen;
    seen.op = int(get_bits(dut.inb_hreq_op, link * 4, 4));
    seen.tag = int(get_bits(dut.inb_hreq_tag, link * 8, 8));
    seen.line = get_bits(dut.inb_hreq_line, link * kLineAddrBits, kLineAddrBits);
    seen.mask = get_bits(dut.inb_hreq_mask, link * 64, 64);
    seen.data = get_line(dut.inb_hreq_data, link);
    if (home.hreq_in_link.empty()) {
      fail("link %d: host request op %d tag %02x that the home never sent", link, seen.op, seen.tag);
    } else {
      if (!(seen == home.hreq_in_link.front())) {
        fail("link %d: host request op %d tag %02x line %011" PRIx64 ", expected op %d tag %02x line %011" PRIx64,
             link, seen.op, seen.tag, seen.line, home.hreq_in_link.front().op, home.hreq_in_link.front().tag,
             home.hreq_in_link.front().line);
      }
      home.hreq_in_link.pop_front();
      home.hreq_taken++;
      HostMsg answer;
      answer.tag = seen.tag;
      answer.due = int64_t(g_cycle) + 1 + host_random_.below(30);
      if (host_random_.percent(10)) {
        answer.op = kMsgHerr;
        answer.data[0] = uint8_t(2 + host_random_.below(2));
      } else if (seen.op == kMsgHrd) {
        answer.op = kMsgHrdData;
        answer.mask = ~0ull;
        answer.data = host_random_.line();
      } else {
        answer.op = kMsgHwrAck;
      }
      home.hcmp_pending.push_back(answer);
    }
  }
  if (get_bits(dut.inb_hcmp_valid, link, 1) && get_bits(dut.inb_hcmp_ready, link, 1)) {
    home.hcmp_in_link.push_back(home.hcmp_pending.front());
    home.hcmp_pending.pop_front();
  }
  if (get_bits(dut.hcmp_valid, link, 1)) {
    HostMsg seen;
    seen.op = int(get_bits(dut.hcmp_op, link * 4, 4));
    seen.tag = int(get_bits(dut.hcmp_tag, link * 8, 8));
    seen.mask = get_bits(dut.hcmp_mask, link * 64, 64);
    seen.data = get_line(dut.hcmp_data, link);
    if (home.state != kRun) fail("link %d: host answer before LRST_ACK", link);
    if (home.hcmp_credits <= 0) fail("link %d: host answer without an hcmp credit", link);
    home.hcmp_credits--;
    home.hcmp_returns.push_back(int64_t(g_cycle) + s_.host_credit_delay + host_random_.below(8));
    if (home.hcmp_in_link.empty()) {
      fail("link %d: host answer op %d tag %02x that the inbound side never offered", link, seen.op, seen.tag);
    } else {
      if (!(seen == home.hcmp_in_link.front())) {
        fail("link %d: host answer op %d tag %02x, expected op %d tag %02x", link, seen.op, seen.tag,
             home.hcmp_in_link.front().op, home.hcmp_in_link.front().tag);
      }
      home.hcmp_in_link.pop_front();
      home.hcmp_seen++;
    }
  }
  if (get_bits(dut.hreq_credit, link, 1)) credit_back(link, "host-request", home.hreq_credits, kHreqGrant);
}

// -----------------------------------------------------------------------------
// Home agent
// -----------------------------------------------------------------------------
void Bench::home_answer(Home& home, Request* request, int tag, LineState& state) {
  Answer answer;
  answer.order = answer_order_++;
  answer.tag = tag;
  answer.request = request;
  int latency = s_.latency + (s_.jitter ? int(random_.below(s_.jitter + 1)) : 0);
  answer.due = int64_t(g_cycle) + latency;
  if (request && s_.edge_pct && random_.percent(s_.edge_pct)) {
    answer.due = std::max<int64_t>(int64_t(g_cycle) + 1,
                                   request->entry_cycle + int64_t(cfg_.timeout) - 3 + int(random_.below(6)));
  }

  uint32_t roll = random_.below(1000);
  int threshold = 0;
  bool error = int(roll) < (threshold += s_.err_permille);
  bool poison = !error && request->kind != kAtomic && int(roll) < (threshold += s_.poison_permille);
  bool wrong = !error && !poison && int(roll) < (threshold += s_.wrong_permille);
  bool lost = !error && !poison && !wrong && int(roll) < (threshold += s_.lost_permille);
  bool late = !error && !poison && !wrong && !lost && int(roll) < (threshold += s_.late_permille);
  if (request->forced_op >= 0 || request->forced_lost) {
    error = request->forced_op == kMsgErr;
    poison = false;
    wrong = false;
    lost = request->forced_lost;
    late = false;
    answer.due = int64_t(g_cycle) + request->forced_delay;
  }

  Line old = state.bytes;
  if (request->kind == kRead) {
    answer.op = error ? kMsgErr : poison ? kMsgPoison : kMsgData;
    answer.data = error ? Line{} : state.bytes;
  } else if (request->kind == kWrite) {
    if (!error) {
      for (int byte = 0; byte < 64; ++byte) {
        if ((request->mask >> byte) & 1) state.bytes[byte] = request->data[byte];
      }
    }
    answer.op = error ? kMsgErr : poison ? kMsgPoison : kMsgAck;
  } else {
    int size = request->atom_wide ? 8 : 4;
    int offset = request->atom_offset;
    auto load = [&](const Line& line, int at) {
      uint64_t value = 0;
      for (int byte = 0; byte < size; ++byte) value |= uint64_t(line[at + byte]) << (8 * byte);
      return value;
    };
    uint64_t value = load(state.bytes, offset);
    uint64_t operand = load(request->data, offset);
    uint64_t sign = 1ull << (size * 8 - 1);
    auto as_signed = [&](uint64_t bits) {
      return int64_t((bits ^ sign) - sign);
    };
    uint64_t result = value;
    switch (request->atom_op) {
      case 1: result = value + operand; break;
      case 2: result = as_signed(value) < as_signed(operand) ? value : operand; break;
      case 3: result = as_signed(value) > as_signed(operand) ? value : operand; break;
      case 4: result = std::min(value, operand); break;
      case 5: result = std::max(value, operand); break;
      case 6: result = value & operand; break;
      case 7: result = value | operand; break;
      case 8: result = value ^ operand; break;
      case 9: result = operand; break;
      case 10: result = value == operand ? load(request->data, offset + size) : value; break;
      default: break;
    }
    if (!error) {
      for (int byte = 0; byte < size; ++byte) state.bytes[offset + byte] = (result >> (8 * byte)) & 0xff;
    }
    answer.op = error ? kMsgErr : kMsgData;
    answer.data = error ? Line{} : old;
  }
  if (wrong) answer.op = (request->kind == kWrite) ? kMsgData : kMsgAck;
  if (answer.op == kMsgAck || answer.op == kMsgErr) answer.data = Line{};
  request->home_op = answer.op;
  request->home_data = answer.data;

  if (lost) {
    request->lost = true;
    home.tags[tag] = request;
    return;
  }
  if (late) answer.due = int64_t(g_cycle) + int64_t(cfg_.timeout) * 3 / 2 + int(random_.below(200));
  home.answers.push_back(answer);
}

// A read or write on the wire takes a credit of its channel, which comes back
// after a delay, and a free tag of its class
void Bench::take_credit(int link, bool write, int tag) {
  Home& home = homes_[link];
  const char* what = write ? "write" : "read";
  int& credits = write ? home.bridge_wr_credits : home.bridge_rd_credits;
  if (home.state != kRun) fail("link %d: %s before LRST_ACK", link, what);
  if (credits <= 0) fail("link %d: %s without a credit", link, what);
  credits--;
  (write ? home.wr_returns : home.rd_returns)
      .push_back(int64_t(g_cycle) + s_.credit_delay + random_.below(s_.credit_jitter + 1));
  if (bool(tag & 0x80) != write) fail("link %d: %s with a %s tag %02x", link, what, write ? "read" : "write", tag);
  if (home.tags.count(tag)) fail("link %d: tag %02x reused while outstanding", link, tag);
}

// A credit the bridge returns to the home
void Bench::credit_back(int link, const char* what, int& credits, int grant) {
  if (homes_[link].state != kRun) fail("link %d: %s credit before LRST_ACK", link, what);
  credits++;
  if (credits > grant) fail("link %d: more %s credits than granted", link, what);
}

// A completion sent before LRST_ACK, which the bridge drops
void Bench::count_drop(Home& home) {
  home.drops_expected++;
  home.drops_total++;
  home.recent_drops.push_back(int64_t(g_cycle));
}

// Data of an LRST_ACK: the read, write and host-completion grants
Line Bench::grant_line() const {
  Line grants{};
  grants[0] = uint8_t(s_.rd_grant);
  grants[1] = uint8_t(s_.wr_grant);
  grants[2] = uint8_t(s_.hcmp_grant);
  return grants;
}

Bench::Answer Bench::new_answer(int op, int64_t due) {
  Answer answer;
  answer.order = answer_order_++;
  answer.op = op;
  answer.due = due;
  return answer;
}

// An LRST_ACK of a handshake that a reset has ended
Bench::Answer Bench::stale_reset_ack(int64_t due) {
  Answer answer = new_answer(kMsgLrstAck, due);
  answer.data = grant_line();
  answer.stale = true;
  return answer;
}

void Bench::home_receive_read(int link, int op, int tag, uint64_t line, int ctx, uint32_t data_low) {
  Home& home = homes_[link];
  LinkBook& book = books_[link];
  if (op == kMsgLrst) {
    if (home.state != kWaitLrst) fail("link %d: second LRST without a reset", link);
    if ((data_low & 0xff) != kCmpGrant) fail("link %d: LRST grants %u completion credits", link, data_low & 0xff);
    if (((data_low >> 8) & 0xff) != kHreqGrant) {
      fail("link %d: LRST grants %u host-request credits", link, (data_low >> 8) & 0xff);
    }
    if ((data_low >> 16) != 0) fail("link %d: LRST carries %#x in data[31:16], which is zero", link, data_low >> 16);
    // No earlier than the answer bound after reset, and as soon as the init
    // walk and the bound allow
    const int64_t earliest = released_at_ + kLrstAnswerBound;
    const int64_t due = std::max(earliest, init_done_at_);
    if (int64_t(g_cycle) < earliest) {
      fail("link %d: LRST %" PRId64 " cycles after reset, inside the %" PRId64 "-cycle answer bound", link,
           int64_t(g_cycle) - released_at_, kLrstAnswerBound);
    }
    if (int64_t(g_cycle) > due + 4) {
      fail("link %d: LRST %" PRId64 " cycles after it was due", link, int64_t(g_cycle) - due);
    }
    home.lrst_seen = true;
    if (link == 0) last_lrst_ = int64_t(g_cycle);
    home.hreq_credits = int((data_low >> 8) & 0xff);
    home.state = kAckPending;
    home.cmp_credits = int(data_low & 0xff);
    home.ack_due = int64_t(g_cycle) + int64_t(s_.ack_delay);
    return;
  }
  if (op != kMsgRd) {
    fail("link %d: opcode %d on the rd channel", link, op);
    return;
  }
  take_credit(link, false, tag);

  auto found = book.unsent_reads.find(line);
  if (found == book.unsent_reads.end() || found->second.empty()) {
    fail("link %d: read of line %011" PRIx64 " that no slice asked for", link, line);
    return;
  }
  Request* request = found->second.front();
  found->second.erase(found->second.begin());
  if (request->ctx != ctx) fail("link %d: read context %d, expected %d", link, ctx, request->ctx);
  if (request->done) fail("link %d: read of line %011" PRIx64 " sent after it was answered", link, line);
  request->send_cycle = int64_t(g_cycle);
  request->tag = tag;

  LineState& state = line_state(line);
  if (state.outstanding_write) {
    fail("link %d: read of line %011" PRIx64 " while a write to it is outstanding", link, line);
  }
  if (int64_t(request->seq) > state.max_seq_arrived) state.max_seq_arrived = int64_t(request->seq);
  home.tags[tag] = request;
  home_answer(home, request, tag, state);
}

void Bench::home_receive_write(int link) {
  Vtb_link& dut = *dut_;
  Home& home = homes_[link];
  LinkBook& book = books_[link];
  int op = int(get_bits(dut.wr_op, link * 4, 4));
  int tag = int(get_bits(dut.wr_tag, link * 8, 8));
  uint64_t line = get_bits(dut.wr_line, link * kLineAddrBits, kLineAddrBits);
  uint64_t mask = get_bits(dut.wr_mask, link * 64, 64);
  Line data = get_line(dut.wr_data, link);
  bool poison = get_bits(dut.wr_poison, link, 1);
  int ctx = int(get_bits(dut.wr_ctx, link * 4, 4));
  int atom_op = int(get_bits(dut.wr_atom_op, link * 4, 4));
  bool atom_wide = get_bits(dut.wr_atom_wide, link, 1);
  int atom_offset = int(get_bits(dut.wr_atom_offset, link * 6, 6));

  if (op != kMsgWr && op != kMsgAtom) {
    fail("link %d: opcode %d on the wr channel", link, op);
    return;
  }
  take_credit(link, true, tag);

  auto found = book.unsent_writes.find(line);
  Request* request = nullptr;
  if (found != book.unsent_writes.end()) {
    for (auto it = found->second.begin(); it != found->second.end(); ++it) {
      if ((*it)->data == data) {
        request = *it;
        found->second.erase(it);
        break;
      }
    }
  }
  if (!request) {
    fail("link %d: write to line %011" PRIx64 " that no slice asked for", link, line);
    return;
  }
  if (request->done) fail("link %d: write to line %011" PRIx64 " sent after it was answered", link, line);
  if (request->mask != mask) fail("link %d: write mask %016" PRIx64 ", expected %016" PRIx64, link, mask, request->mask);
  if (request->ctx != ctx) fail("link %d: write context %d, expected %d", link, ctx, request->ctx);
  if (request->kind == kWrite) {
    if (op != kMsgWr || poison != request->poison || atom_op || atom_wide || atom_offset) {
      fail("link %d: write message fields differ from the request", link);
    }
  } else {
    if (op != kMsgAtom || atom_op != request->atom_op || atom_wide != request->atom_wide
        || atom_offset != request->atom_offset || poison) {
      fail("link %d: far atomic message fields differ from the request", link);
    }
  }
  if (request->kind == kAtomic && request->guard && guard_failed(request->guard)) {
    fail("link %d: far atomic %" PRIu64 " sent although its writeback %" PRIu64 " failed", link, request->id,
         request->guard->id);
  }
  request->send_cycle = int64_t(g_cycle);
  request->tag = tag;
  book.sent_writes++;
  home.writes_sent++;

  LineState& state = line_state(line);
  if (state.outstanding_write) {
    Request* other = state.outstanding_write;
    fail("link %d: write %" PRIu64 " to line %011" PRIx64 " while write %" PRIu64
         " (sent at %" PRId64 ", link %d%s) is outstanding",
         link, request->id, line, other->id, other->send_cycle, other->link, other->abandoned ? ", abandoned" : "");
  }
  if (int64_t(request->seq) <= state.max_seq_arrived) {
    fail("link %d: write %" PRIu64 " to line %011" PRIx64 " arrived after later request %" PRId64, link,
         request->seq, line, state.max_seq_arrived);
  }
  state.max_seq_arrived = int64_t(request->seq);
  state.outstanding_write = request;
  home.tags[tag] = request;
  home_answer(home, request, tag, state);
}

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
void Bench::finish_request(Request* request, int status) {
  if (request->bound && int64_t(g_cycle) - request->entry_cycle > request->bound) {
    fail("request %" PRIu64 " (line %011" PRIx64 ") answered %" PRId64 " cycles after entry, bound %" PRId64,
         request->id, request->line, int64_t(g_cycle) - request->entry_cycle, request->bound);
  }
  request->done = true;
  request->done_cycle = int64_t(g_cycle);
  request->answer_status = status;
  books_[request->link].status_answers[status]++;
  if (status == kTimeout) timeouts_seen_++;
  if (request->kind != kWrite) {
    Slice& fake = slices_[request->slice];
    fake.by_mshr.erase(request->mshr);
    fake.free_mshrs.push_back(request->mshr);
    if (--fake.reads_in_flight[request->line] == 0) fake.reads_in_flight.erase(request->line);
  } else if (s_.unique_acct) {
    free_accts_.push_back(request->acct);
  }
  if (request->kind == kWrite) {
    auto& list = books_[request->link].writes_by_acct[request->acct];
    list.erase(std::find(list.begin(), list.end(), request));
  }
  // A request answered unsent was discarded by the link and never leaves
  if (request->send_cycle < 0) {
    auto& unsent = request->kind == kRead ? books_[request->link].unsent_reads[request->line]
                                          : books_[request->link].unsent_writes[request->line];
    auto found = std::find(unsent.begin(), unsent.end(), request);
    if (found != unsent.end()) unsent.erase(found);
  }
}

// A timeout answer comes no earlier than the timeout after entry, and never
// for a request whose answer reached the link before that
void Bench::check_timeout_answer(Request* request, int status, int64_t cycle) {
  if (status != kTimeout) return;
  if (request->entry_cycle < 0) {
    fail("request %" PRIu64 " timed out before it reached its link", request->id);
    return;
  }
  int64_t elapsed = cycle - request->entry_cycle;
  worst_early_ = std::min(worst_early_, elapsed - int64_t(cfg_.timeout));
  worst_overrun_ = std::max(worst_overrun_, elapsed - int64_t(bound_high()));
  worst_overrun_kind_[request->kind] = std::max(worst_overrun_kind_[request->kind], elapsed - int64_t(bound_high()));
  if (elapsed < int64_t(cfg_.timeout)) {
    fail("request %" PRIu64 " timed out %" PRId64 " cycles after entry, timeout %u", request->id, elapsed,
         cfg_.timeout);
  }
  if (request->home_answer_cycle >= 0 && request->home_answer_cycle < request->entry_cycle + int64_t(cfg_.timeout)) {
    fail("request %" PRIu64 " timed out although its answer arrived %" PRId64 " cycles after entry",
         request->id, request->home_answer_cycle - request->entry_cycle);
  }
  if (request->send_cycle < 0 && !(request->guard && !guard_ok(request->guard))) check_unsent_timeout(request);
  if (s_.strict_timeout && elapsed > int64_t(bound_high())) {
    fail("request %" PRIu64 " (kind %d, %s, slice %d, line %011" PRIx64 ", entry %" PRId64
         ") timeout answer %" PRId64 " cycles after entry, bound %" PRIu64,
         request->id, request->kind, request->send_cycle < 0 ? "unsent" : "sent", request->slice, request->line,
         request->entry_cycle, elapsed, bound_high());
  }
}

// A request that expires unsent must have been held, in the cycles before
// it could expire, by something the home caused: no credit, no free tracker
// or no link, an older request of its slice still waiting, or a write to its
// line hash that the home had not answered. A request free to go in enough
// of those cycles would have been sent.
void Bench::check_unsent_timeout(const Request* request) {
  constexpr int64_t kWindow = 64;
  constexpr int64_t kOpenLimit = 8;
  const int64_t window_end = request->entry_cycle + int64_t(cfg_.timeout);
  const int64_t window_start = window_end - kWindow;
  const int bit = request->kind == kRead ? 1 : 2;
  const auto& history = open_history_[request->link];
  int64_t open = 0;
  for (int64_t cycle = std::max<int64_t>(window_start, 0); cycle < window_end; ++cycle) {
    if (cycle < int64_t(history.size()) && (history[size_t(cycle)] & bit)) open++;
  }
  if (open < kOpenLimit) return;

  // Older requests of the same slice queue that were still waiting, and the
  // last cycle one of them left, when this one took its place aside
  int64_t moved = request->entry_cycle;
  const uint32_t hash = line_hash(request->line);
  for (const auto& stored : store_) {
    const Request* other = stored.get();
    if (other == request || other->link != request->link || other->slice != request->slice) continue;
    if (other->entry_cycle < 0 || other->entry_cycle >= request->entry_cycle || other->abandoned) continue;
    int64_t left = other->send_cycle >= 0 ? other->send_cycle : (other->done ? other->done_cycle : INT64_MAX);
    if (left >= window_start) return;
    moved = std::max(moved, left);
  }
  for (const auto& stored : store_) {
    const Request* other = stored.get();
    if (other == request || other->link != request->link || other->kind == kRead || other->abandoned) continue;
    if (other->send_cycle < 0 || other->send_cycle > moved + 2 || line_hash(other->line) != hash) continue;
    if (other->home_answer_cycle < 0 || other->home_answer_cycle + 4 >= window_start) return;
  }
  fail("request %" PRIu64 " (kind %d, slice %d, line %011" PRIx64 ") expired unsent although it was free to go in "
       "%" PRId64 " of the %" PRId64 " cycles before its timeout",
       request->id, request->kind, request->slice, request->line, open, kWindow);
}

void Bench::check_fill(int slice) {
  Vtb_link& dut = *dut_;
  int mshr = int(get_bits(dut.fill_mshr, slice * 7, 7));
  int status = int(get_bits(dut.fill_status, slice * 2, 2));
  int fill_slice = int(get_bits(dut.fill_slice, slice, 1));
  Line data = get_line(dut.fill_data, slice);
  if (fill_slice != slice) fail("slice %d got a fill for slice %d", slice, fill_slice);
  auto found = slices_[slice].by_mshr.find(mshr);
  if (found == slices_[slice].by_mshr.end()) {
    fail("slice %d: fill for MSHR %d with nothing outstanding (status %s)", slice, mshr, kStatusName[status]);
    return;
  }
  Request* request = found->second;
  bool refused = status == kTimeout && request->kind == kAtomic && request->guard && request->send_cycle < 0
                 && int64_t(g_cycle) - request->entry_cycle < int64_t(cfg_.timeout);
  if (refused) {
    // A far atomic whose writeback failed is answered unsent, before its own
    // timeout
    if (guard_ok(request->guard)) {
      fail("slice %d MSHR %d: far atomic %" PRIu64 " refused although its writeback %" PRIu64 " did not fail",
           slice, mshr, request->id, request->guard->id);
    }
    refused_atomics_++;
  } else if (status == kTimeout) {
    check_timeout_answer(request, status, int64_t(g_cycle));
  } else if (request->home_answer_cycle < 0) {
    fail("slice %d MSHR %d: %s fill before the home answered", slice, mshr, kStatusName[status]);
  } else {
    int expected = expected_status(request->kind, request->home_op);
    if (status != expected) {
      fail("slice %d MSHR %d: fill status %s, expected %s", slice, mshr, kStatusName[status],
           kStatusName[expected]);
    }
    bool has_data = request->home_op == kMsgData || request->home_op == kMsgPoison;
    Line expected_data = has_data ? request->home_data : Line{};
    if (data != expected_data) {
      fail("slice %d MSHR %d: fill data\n  %s\nexpected\n  %s", slice, mshr, line_hex(data).c_str(),
           line_hex(expected_data).c_str());
    }
  }
  finish_request(request, status);
}

// Write answers name only their counter, so the scoreboard picks the
// outstanding write of that counter that the answer can belong to
void Bench::check_ack(int link, int acct, int status) {
  auto& list = books_[link].writes_by_acct[acct];
  Request* chosen = nullptr;
  if (status == kTimeout) {
    // Writes the home has not answered go first, because a late home answer
    // may still reach the link before its write expires and be answered ok
    for (int pass = 0; pass < 2 && !chosen; ++pass) {
      for (Request* request : list) {
        if (request->entry_cycle < 0) continue;
        if (int64_t(g_cycle) - request->entry_cycle < int64_t(cfg_.timeout)) continue;
        if (request->home_answer_cycle >= 0
            && request->home_answer_cycle < request->entry_cycle + int64_t(cfg_.timeout)) {
          continue;
        }
        if (pass == 0 && request->home_answer_cycle >= 0) continue;
        if (!chosen || request->entry_cycle < chosen->entry_cycle) chosen = request;
      }
    }
    if (!chosen) {
      fail("link %d: timeout answer for counter %d with no write that can have expired", link, acct);
      return;
    }
    check_timeout_answer(chosen, status, int64_t(g_cycle));
  } else {
    // Answers that surely came in time go first
    for (int pass = 0; pass < 2 && !chosen; ++pass) {
      for (Request* request : list) {
        if (request->home_answer_cycle < 0) continue;
        if (expected_status(kWrite, request->home_op) != status) continue;
        bool in_time = request->entry_cycle >= 0
                       && request->home_answer_cycle < request->entry_cycle + int64_t(cfg_.timeout);
        if (pass == 0 && !in_time) continue;
        if (!chosen || request->home_answer_cycle < chosen->home_answer_cycle) chosen = request;
      }
    }
    if (!chosen) chosen = reassign_timeout(link, acct, status);
    if (!chosen) {
      fail("link %d: %s answer for counter %d with no such answer from the home", link, kStatusName[status], acct);
      return;
    }
  }
  finish_request(chosen, status);
}

// With several expired writes of one counter, a timeout answer may have been
// given to a write whose late answer the link then sent on, while the link
// had timed out another write of that counter. Both choices were open when
// the timeout arrived, so the timeout moves to the other write, which must
// have been just as expired then, and the answered write is reopened.
Request* Bench::reassign_timeout(int link, int acct, int status) {
  const int64_t timeout = int64_t(cfg_.timeout);
  auto& list = books_[link].writes_by_acct[acct];
  for (auto& stored : store_) {
    Request* answered = stored.get();
    if (answered->link != link || answered->kind != kWrite || answered->acct != acct || !answered->done
        || answered->answer_status != kTimeout || answered->home_answer_cycle < 0
        || expected_status(kWrite, answered->home_op) != status) {
      continue;
    }
    const int64_t given = answered->done_cycle;
    Request* other = nullptr;
    for (Request* request : list) {
      if (request->entry_cycle < 0 || given - request->entry_cycle < timeout) continue;
      if (request->home_answer_cycle >= 0 && request->home_answer_cycle < request->entry_cycle + timeout) continue;
      if (!other || request->entry_cycle < other->entry_cycle) other = request;
    }
    if (!other) continue;
    LinkBook& book = books_[link];
    book.status_answers[kTimeout]--;
    timeouts_seen_--;
    if (answered->home_answer_cycle > given) late_drops_expected_--;
    check_timeout_answer(other, kTimeout, given);
    finish_request(other, kTimeout);
    other->done_cycle = given;
    if (other->home_answer_cycle >= 0) late_drops_expected_++;
    answered->done = false;
    answered->answer_status = -1;
    list.push_back(answered);
    return answered;
  }
  return nullptr;
}

void Bench::check_deadlines() {
  uint64_t allowance = s_.strict_timeout ? 8 : s_.answer_allowance;
  for (auto& stored : store_) {
    Request* request = stored.get();
    if (request->done || request->abandoned || request->entry_cycle < 0) continue;
    int64_t deadline = request->entry_cycle + int64_t(bound_high() + allowance);
    if (request->home_answer_cycle >= 0
        && request->home_answer_cycle < request->entry_cycle + int64_t(bound_high())) {
      deadline = std::max<int64_t>(deadline, request->home_answer_cycle + int64_t(allowance));
    }
    if (int64_t(g_cycle) > deadline) {
      fail("request %" PRIu64 " (kind %d, slice %d, line %011" PRIx64 ") unanswered %" PRId64
           " cycles after entry",
           request->id, request->kind, request->slice, request->line, int64_t(g_cycle) - request->entry_cycle);
      request->abandoned = true;
    }
  }
}

bool Bench::read_credit_held() const {
  for (const auto& hold : s_.read_credit_holds) {
    if (int64_t(g_cycle) >= hold.first && int64_t(g_cycle) < hold.second) return true;
  }
  return false;
}

// In the aside write expiry cases: for each write that expired unsent, the
// younger requests of its link answered with timeout from T after the
// write's entry until its own timeout answer. Reads count only on the
// write's slice, whose discard slot they take. A run where no younger
// timeout was answered between T and the bound after a write's entry, and
// so could have gone ahead of it, has not built the case.
void Bench::count_requests_ahead_of_writes() {
  uint64_t most_reads = 0;
  uint64_t most_writes = 0;
  uint64_t writes = 0;
  uint64_t met = 0;
  uint64_t ahead = 0;
  for (const auto& stored : store_) {
    const Request* write = stored.get();
    if (write->kind != kWrite || write->forced_lost || !write->done || write->abandoned
        || write->answer_status != kTimeout || write->send_cycle >= 0) {
      continue;
    }
    const int64_t expiry = write->entry_cycle + int64_t(cfg_.timeout);
    uint64_t reads = 0;
    uint64_t other_writes = 0;
    uint64_t contenders = 0;
    for (const auto& other_stored : store_) {
      const Request* other = other_stored.get();
      if (other == write || other->link != write->link || other->answer_status != kTimeout) continue;
      const bool older = other->entry_cycle < write->entry_cycle
                         || (other->entry_cycle == write->entry_cycle && other->id < write->id);
      if (older) continue;
      if (other->done_cycle >= expiry && other->done_cycle <= write->entry_cycle + int64_t(bound_high())
          && (other->kind == kWrite || other->slice == write->slice)) {
        contenders++;
      }
      if (other->done_cycle < expiry || other->done_cycle >= write->done_cycle) continue;
      if (other->kind == kRead && other->slice == write->slice) reads++;
      if (other->kind == kWrite) other_writes++;
    }
    std::printf("unsent write %" PRIu64 " slice %d left its queue head %" PRId64 " cycles after entry: timeout answer %"
                PRId64 " cycles after entry, after %" PRIu64 " younger reads of its slice and %" PRIu64
                " younger writes answered with timeout since T\n",
                write->id, write->slice, write->head_cycle - write->entry_cycle, write->done_cycle - write->entry_cycle,
                reads, other_writes);
    most_reads = std::max(most_reads, reads);
    most_writes = std::max(most_writes, other_writes);
    writes++;
    met += contenders > 0;
    ahead += reads + other_writes > 0;
  }
  std::printf("writes expired unsent: %" PRIu64 ", %" PRIu64 " of them beside younger timeouts, %" PRIu64
              " answered after younger timeouts, at most %" PRIu64 " reads and %" PRIu64 " writes\n",
              writes, met, ahead, most_reads, most_writes);
  if (met == 0) fail("no younger timeout was answered beside an unsent write's expiry, so the case was not built");
}

// In the far atomic and write expiry case: timeout answers of far atomics
// and writes that expired on the wire, counted in windows of T/2 cycles. A
// run in which no window holds at least 12 of each class has not built the
// case.
void Bench::count_atomic_write_expiry() {
  std::vector<std::pair<int64_t, Kind>> answers;
  for (const auto& stored : store_) {
    const Request* request = stored.get();
    if (request->kind == kRead || request->abandoned || !request->done) continue;
    if (request->answer_status != kTimeout || request->send_cycle < 0) continue;
    answers.push_back({request->done_cycle, request->kind});
  }
  std::sort(answers.begin(), answers.end());
  const int64_t window = int64_t(cfg_.timeout) / 2;
  int64_t best = 0;
  size_t last = 0;
  int counts[3] = {};
  for (size_t first = 0; first < answers.size(); ++first) {
    while (last < answers.size() && answers[last].first < answers[first].first + window) {
      counts[answers[last].second]++;
      last++;
    }
    best = std::max<int64_t>(best, std::min(counts[kWrite], counts[kAtomic]));
    counts[answers[first].second]--;
  }
  std::printf("timeout answers of requests on the wire: %zu, at most %" PRId64
              " of each class within %" PRId64 " cycles\n",
              answers.size(), best, window);
  if (best < 12) fail("far atomics and writes did not expire on the wire together, so the case was not built");
}

// In key_order_reads: every write or far atomic must be sent after each
// older read of its line key from the other slice, which the held read
// credits keep at that slice's head. A pair where the write went first
// broke the age order between slices.
void Bench::check_key_order_reads() {
  uint64_t pairs = 0;
  int64_t least_wait = INT64_MAX;
  for (const auto& stored : store_) {
    const Request* write = stored.get();
    if (write->kind == kRead || write->entry_cycle < 0) continue;
    for (const auto& other_stored : store_) {
      const Request* read = other_stored.get();
      if (read->kind != kRead || read->slice == write->slice || read->link != write->link) continue;
      if (read->entry_cycle < 0 || read->entry_cycle >= write->entry_cycle) continue;
      if (line_key(read->line) != line_key(write->line)) continue;
      pairs++;
      if (read->send_cycle < 0 || write->send_cycle < 0) {
        fail("request %" PRIu64 " or the older read %" PRIu64 " of its key was never sent", write->id, read->id);
        continue;
      }
      least_wait = std::min(least_wait, write->send_cycle - write->entry_cycle);
      if (write->send_cycle <= read->send_cycle) {
        fail("%s %" PRIu64 " (slice %d, line %011" PRIx64 ") sent in cycle %" PRId64 ", ahead of the older read %" PRIu64
             " (slice %d, line %011" PRIx64 ") of its key, sent in cycle %" PRId64,
             write->kind == kWrite ? "write" : "far atomic", write->id, write->slice, write->line, write->send_cycle,
             read->id, read->slice, read->line, read->send_cycle);
      }
    }
  }
  std::printf("key order: %" PRIu64 " writes and far atomics behind an older read of their key in the other slice,"
              " the quickest sent %" PRId64 " cycles after entry\n",
              pairs, pairs ? least_wait : int64_t(0));
  if (pairs < uint64_t(s_.rounds)) fail("only %" PRIu64 " of %d rounds built the case", pairs, s_.rounds);
}

// Answer bound of a system-scope load or atomic, 32 + j (H + 16) + n cycles,
// taken here from the request's entry into its slice-to-link queue to its
// fill. The port adds cycles on both sides, so a request over the bound here
// is over it at the ports too. H is the slowest home answer of the run. j
// counts the request and the writes and far atomics of its line hash ahead of
// it on its link that were unanswered at the start, n the messages on the rd
// and wr channels from the start to its own, both ends counted. A request
// aside is taken to leave in the cycle it reaches the wire.
void Bench::check_answer_bounds() {
  uint64_t checked = 0;
  int64_t smallest = INT64_MAX;
  int64_t most_aside = 0;
  int64_t fewest_rivals = INT64_MAX;
  int64_t most_passed = 0;
  for (const auto& stored : store_) {
    const Request* request = stored.get();
    if (!request->answer_bound || request->abandoned) continue;
    if (!request->done || request->send_cycle < 0 || request->answer_status != kOk) {
      fail("request %" PRIu64 " (line %011" PRIx64 ") under the answer bound was %s", request->id, request->line,
           !request->done ? "never answered" : request->send_cycle < 0 ? "never sent" : "answered with an error");
      continue;
    }
    int64_t start = request->entry_cycle;
    const Request* mover = request->mover;
    if (mover) {
      const int64_t left = mover->send_cycle >= 0 ? mover->send_cycle : mover->done_cycle;
      if (left < 0) fail("request %" PRIu64 ": the request aside ahead of it never left", request->id);
      start = std::max(start, left);
    }
    int64_t j = 1;
    const uint32_t hash = line_hash(request->line);
    for (const auto& other_stored : store_) {
      const Request* other = other_stored.get();
      if (other == request || other->link != request->link || other->kind == kRead || other->abandoned) continue;
      if (other->entry_cycle < 0 || other->entry_cycle > request->entry_cycle) continue;
      if (other->entry_cycle == request->entry_cycle && other->id > request->id) continue;
      if (line_hash(other->line) != hash) continue;
      if (other->home_answer_cycle >= 0 && other->home_answer_cycle < start) continue;
      if (other->done && other->done_cycle < start) continue;
      j++;
    }
    const auto& history = message_history_[request->link];
    const int64_t before = start > 0 ? int64_t(history[size_t(start - 1)]) : 0;
    const int64_t n = int64_t(history[size_t(request->send_cycle)]) - before;
    const int64_t bound = 32 + j * (home_latency_max_ + 16) + n;
    const int64_t latency = request->done_cycle - start;
    // Requests of its slice and link that had left the queue head but not
    // the link when it left the head, itself included: those aside
    int64_t aside = 0;
    for (const auto& other_stored : store_) {
      const Request* other = other_stored.get();
      if (other->link != request->link || other->slice != request->slice || other->head_cycle < 0) continue;
      if (other->head_cycle > request->head_cycle) continue;
      const int64_t left = other->send_cycle >= 0 ? other->send_cycle : other->done_cycle;
      aside += other == request || left > request->head_cycle;
    }
    most_aside = std::max(most_aside, aside);
    // Younger writes of its line hash from another slice that had entered
    // before it left, and those of them with its key sent ahead of it
    int64_t rivals = 0;
    int64_t passed = 0;
    for (const auto& other_stored : store_) {
      const Request* other = other_stored.get();
      if (other->link != request->link || other->slice == request->slice || other->kind == kRead) continue;
      if (other->entry_cycle <= request->entry_cycle || other->entry_cycle > request->send_cycle) continue;
      if (line_hash(other->line) != hash) continue;
      rivals++;
      passed += other->send_cycle >= 0 && other->send_cycle < request->send_cycle
          && line_key(other->line) == line_key(request->line);
    }
    fewest_rivals = std::min(fewest_rivals, rivals);
    most_passed = std::max(most_passed, passed);
    std::printf("answer bound: request %" PRIu64 " (%s, slice %d) aside %" PRId64 " j %" PRId64 " n %" PRId64
                " start +%" PRId64 " latency %" PRId64 " bound %" PRId64 " margin %" PRId64
                ", other-slice writes of its hash %" PRId64 " waiting, %" PRId64 " of its key sent ahead\n",
                request->id, request->kind == kRead ? "load" : "far atomic", request->slice, aside, j, n,
                start - request->entry_cycle, latency, bound, bound - latency, rivals, passed);
    if (latency > bound) {
      fail("request %" PRIu64 " (line %011" PRIx64 ") answered %" PRId64 " cycles after its start, bound %" PRId64
           " (j %" PRId64 ", H %" PRId64 ", n %" PRId64 ")",
           request->id, request->line, latency, bound, j, home_latency_max_, n);
    }
    smallest = std::min(smallest, bound - latency);
    checked++;
  }
  if (checked) {
    std::printf("answer bound: %" PRIu64 " requests checked at H = %" PRId64 ", smallest margin %" PRId64
                " cycles, up to %" PRId64 " requests aside\n",
                checked, home_latency_max_, smallest, most_aside);
    if (s_.script != "aside_other_writes" && most_aside < 32) {
      fail("no checked request stood aside as the 32nd, so the case was not built");
    }
    if (s_.script == "aside_other_writes") {
      std::printf("answer bound: at least %" PRId64 " younger writes of the other slice waited on each request's"
                  " hash, at most %" PRId64 " of its key were sent ahead of one\n",
                  fewest_rivals, most_passed);
      if (fewest_rivals < 2) fail("a checked request met fewer than two other-slice writes of its hash");
      if (most_passed > 0) fail("a younger other-slice write of a checked request's key was sent ahead of it");
    }
  }
}

// -----------------------------------------------------------------------------
// Sample outputs and update the model
// -----------------------------------------------------------------------------
void Bench::sample_and_update() {
  Vtb_link& dut = *dut_;
  if (reset_asserted_) return;

  // Slice pushes
  std::array<std::array<int64_t, 2>, kLinks> class_pushes{};
  for (int slice = 0; slice < kSlices; ++slice) {
    Request* request = slices_[slice].pending;
    if (!request || !get_bits(dut.req_ready, slice, 1)) continue;
    if (request->kind != kWrite) class_pushes[request->link][0]++;
    if (request->kind != kRead) class_pushes[request->link][1]++;
    request->push_cycle = int64_t(g_cycle);
    request->entry_cycle = int64_t(g_cycle);
    request->entered_down = !get_bits(dut.link_up, request->link, 1);
    LinkBook& book = books_[request->link];
    book.queues[slice].push_back(request);
    if (request->kind == kRead) {
      book.unsent_reads[request->line].push_back(request);
    } else {
      book.unsent_writes[request->line].push_back(request);
      if (request->kind == kWrite) {
        book.writes_by_acct[request->acct].push_back(request);
        book.pushed_writes++;
      }
    }
    slices_[slice].pending = nullptr;
    last_pushed_[slice] = request;
    issued_++;
  }

  // Intake limit. Reads and far atomics count as fills, writes and far
  // atomics as write answers, and each class may run at most T/8 - 4 ahead
  // of one per cycle over any stretch of cycles.
  const int64_t intake_limit = int64_t(cfg_.timeout) / 8 - 4;
  for (int link = 0; link < kLinks; ++link) {
    for (int answer_class = 0; answer_class < 2; ++answer_class) {
      int64_t& sum = intake_sum_[link][answer_class];
      int64_t& low = intake_low_[link][answer_class];
      sum += class_pushes[link][answer_class] - 1;
      intake_most_ahead_ = std::max(intake_most_ahead_, sum - low);
      if (sum - low > intake_limit) {
        fail("link %d took %s %" PRId64 " ahead of one per cycle, limit %" PRId64, link,
             answer_class == 0 ? "reads and far atomics" : "writes and far atomics", sum - low, intake_limit);
        low = sum;
      }
      low = std::min(low, sum);
    }
  }

  for (auto& stored : store_) {
    if (s_.script.empty()) break;
    Request* request = stored.get();
    if (!request->prompt || request->done || request->send_cycle >= 0 || request->entry_cycle < 0) continue;
    // A request that enters while its link is down (in the reset
    // handshake's quiet period, say), or behind requests that did, waits for
    // the link and that backlog, so it has something to wait for
    if (request->entry_cycle == int64_t(g_cycle)) {
      bool behind_backlog = request->entered_down;
      for (const Request* queued : books_[request->link].queues[request->slice]) {
        behind_backlog = behind_backlog || (queued != request && queued->entered_down && queued->send_cycle < 0);
      }
      if (behind_backlog) {
        request->prompt = false;
        continue;
      }
    }
    if (int64_t(g_cycle) > request->entry_cycle + 8) {
      fail("request %" PRIu64 " (line %011" PRIx64 ") with nothing to wait for not sent within 8 cycles", request->id,
           request->line);
      request->prompt = false;
    }
  }

  // Queue heads: departures
  for (int link = 0; link < kLinks; ++link) {
    for (int slice = 0; slice < kSlices; ++slice) {
      auto& queue = books_[link].queues[slice];
      bool valid = get_bits(dut.head_valid, link * kSlices + slice, 1);
      bool ready = get_bits(dut.head_ready, link * kSlices + slice, 1);
      if (valid) {
        if (queue.empty()) {
          fail("link %d slice %d: queue head with nothing pushed", link, slice);
          continue;
        }
        if (ready) {
          queue.front()->head_cycle = int64_t(g_cycle);
          queue.pop_front();
        }
      } else if (ready) {
        fail("link %d slice %d: head taken while not valid", link, slice);
      }
    }
  }

  // Wire
  for (int link = 0; link < kLinks; ++link) {
    Home& home = homes_[link];
    if (get_bits(dut.rd_valid, link, 1)) {
      int op = int(get_bits(dut.rd_op, link * 4, 4));
      home_receive_read(link, op, int(get_bits(dut.rd_tag, link * 8, 8)),
                        get_bits(dut.rd_line, link * kLineAddrBits, kLineAddrBits),
                        int(get_bits(dut.rd_ctx, link * 4, 4)), uint32_t(get_bits(dut.rd_data_low, link * 32, 32)));
      if (op == kMsgRd) {
        if (home.first_read < 0) home.first_read = int64_t(g_cycle);
        home.last_read = int64_t(g_cycle);
        home.read_cycles++;
      }
    }
    if (get_bits(dut.wr_valid, link, 1)) {
      home_receive_write(link);
      if (home.first_write < 0) home.first_write = int64_t(g_cycle);
      home.last_write = int64_t(g_cycle);
      home.write_cycles++;
      // Each write answers the oldest acknowledgement still waiting for one
      if (!home.waiting_acks.empty() && home.waiting_acks.front() < int64_t(g_cycle)) {
        int latency = int(int64_t(g_cycle) - home.waiting_acks.front());
        home.waiting_acks.pop_front();
        ack_latency_histogram_[latency]++;
      }
    }
    sample_host(link);
    if (get_bits(dut.cmp_credit, link, 1)) credit_back(link, "completion", home.cmp_credits, kCmpGrant);
    if (get_bits(dut.err_valid, link, 1)) {
      int type = int(get_bits(dut.err_type, link * 4, 4));
      books_[link].err_events[type & 7]++;
    }
  }

  for (int link = 0; link < kLinks; ++link) {
    auto& history = message_history_[link];
    const uint64_t before = history.empty() ? 0 : history.back();
    history.resize(g_cycle + 1, before);
    history[g_cycle] = before + get_bits(dut.rd_valid, link, 1) + get_bits(dut.wr_valid, link, 1);
  }

  for (int link = 0; link < kLinks; ++link) {
    const Home& home = homes_[link];
    int reads_out = 0;
    int writes_out = 0;
    for (const auto& entry : home.tags) (entry.first & 0x80 ? writes_out : reads_out)++;
    uint8_t open = 0;
    if (home.state == kRun && !reset_asserted_) {
      open |= (home.bridge_rd_credits > 0 && reads_out < kTrackers) ? 1 : 0;
      open |= (home.bridge_wr_credits > 0 && writes_out < kTrackers) ? 2 : 0;
    }
    auto& history = open_history_[link];
    if (history.size() <= g_cycle) history.resize(g_cycle + 1, 0);
    history[g_cycle] = open;
  }

  for (int link = 0; link < kLinks; ++link) {
    Home& home = homes_[link];
    while (!home.waiting_acks.empty() && home.waiting_acks.front() + 3 < int64_t(g_cycle)) {
      fail("link %d: no write within 3 cycles of the acknowledgement at cycle %" PRId64, link,
           home.waiting_acks.front());
      ack_latency_histogram_[99]++;
      home.waiting_acks.pop_front();
    }
  }

  // Answers
  for (int slice = 0; slice < kSlices; ++slice) {
    if (get_bits(dut.fill_valid, slice, 1) && get_bits(dut.fill_ready, slice, 1)) check_fill(slice);
  }
  for (int link = 0; link < kLinks; ++link) {
    if (get_bits(dut.ack_valid, link, 1)) {
      check_ack(link, int(get_bits(dut.ack_acct, link * 6, 6)), int(get_bits(dut.ack_status, link * 2, 2)));
    }
  }
}

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
void Bench::apply_reset(bool asserted) {
  reset_asserted_ = asserted;
  intake_sum_ = {};
  intake_low_ = {};
  if (!asserted) {
    released_at_ = int64_t(g_cycle);
    init_done_at_ = int64_t(g_cycle + s_.init_delay);
    // Every slice offers a request in the first cycle after the reset
    offer_now_ = true;
    return;
  }
  init_done_at_ = -1;
  // Everything in flight is dropped, and the slices start again
  for (auto& stored : store_) {
    if (!stored->done) stored->abandoned = true, stored->done = true;
  }
  for (int slice = 0; slice < kSlices; ++slice) {
    Slice& fake = slices_[slice];
    fake.pending = nullptr;
    fake.by_mshr.clear();
    fake.reads_in_flight.clear();
    fake.free_mshrs.clear();
    for (int mshr = 0; mshr < 128; ++mshr) fake.free_mshrs.push_back(mshr);
  }
  free_accts_.clear();
  for (int acct = 0; acct < 64; ++acct) free_accts_.push_back(acct);
  for (int link = 0; link < kLinks; ++link) {
    LinkBook& book = books_[link];
    book.unsent_reads.clear();
    book.unsent_writes.clear();
    for (auto& queue : book.queues) queue.clear();
    for (auto& list : book.writes_by_acct) list.clear();
    Home& home = homes_[link];
    // A drop reaches the error output two cycles after it arrives, and a
    // reset before then clears its report
    for (int64_t cycle : home.recent_drops) home.drops_cut_by_reset += cycle + 2 >= int64_t(g_cycle);
    home.recent_drops.clear();
    // The home still answers the LRST it holds, at the time it meant to
    if (home.state == kAckPending) {
      Answer answer = stale_reset_ack(home.ack_due);
      answer.cut_ack = true;
      home.answers.push_back(answer);
    }
    home.state = kWaitLrst;
    home.cmp_credits = 0;
    home.bridge_rd_credits = 0;
    home.bridge_wr_credits = 0;
    home.tags.clear();
    home.drops_expected = 0;
    home.hreq_credits = 0;
    home.hcmp_credits = 0;
    home.hcmp_returns.clear();
    home.hreq_in_link.clear();
    home.hcmp_pending.clear();
    home.hcmp_in_link.clear();
    int stale = 0;
    for (Answer& answer : home.answers) {
      if (answer.cut_ack) continue;
      answer.stale = true;
      stale++;
    }
    // The acknowledgement of the handshake before the reset, once more, while
    // the bridge waits for the new one
    if (s_.replay_reset_ack && home.lrst_seen) {
      Answer answer = stale_reset_ack(int64_t(g_cycle) + int64_t(s_.init_delay) + 25);
      answer.replay = true;
      home.answers.push_back(answer);
      home.replay_pending = true;
    }
    // The home also repeats a few old answers after the reset, half of them
    // before the new LRST and half between it and its LRST_ACK
    for (int extra = 0; extra < s_.stale_per_reset; ++extra) {
      Answer answer = new_answer(kMsgAck, int64_t(g_cycle) + int64_t(s_.init_delay) + 20 + extra);
      answer.tag = 0x80 | int(random_.below(128));
      if (extra % 2) answer.due = int64_t(g_cycle) + kLrstAnswerBound + 20 + extra;
      answer.stale = true;
      home.answers.push_back(answer);
      stale++;
    }
    home.stale_left = std::min(stale, s_.stale_per_reset);
  }
}

bool Bench::quiet() const {
  for (auto& stored : store_) {
    if (!stored->done && !stored->abandoned) return false;
  }
  for (int slice = 0; slice < kSlices; ++slice) {
    if (slices_[slice].pending) return false;
  }
  return true;
}

void Bench::tick() {
  Vtb_link& dut = *dut_;
  // Simulation time counts cycles, so assertion messages name the cycle
  dut.clk = 0;
  drive();
  dut.eval();
  sample_and_update();
#ifdef TRACE_ON
  trace_->dump(context_->time() * 2);
#endif
  context_->timeInc(1);
  dut.clk = 1;
  dut.eval();
#ifdef TRACE_ON
  trace_->dump(context_->time() * 2 - 1);
  trace_->flush();
#endif
  g_cycle++;
}

void Bench::report() {
  for (int link = 0; link < kLinks; ++link) {
    const LinkBook& book = books_[link];
    std::printf("link %d: answers ok %" PRIu64 " timeout %" PRIu64 " poison %" PRIu64 " link_err %" PRIu64
                "; reports answer %" PRIu64 " poison %" PRIu64 " timeout %" PRIu64 " free-tag %" PRIu64
                " before-ack %" PRIu64 "; drop count %u\n",
                link, book.status_answers[kOk], book.status_answers[kTimeout], book.status_answers[kPoison],
                book.status_answers[kLinkErr], book.err_events[kErrAnswer], book.err_events[kErrPoison],
                book.err_events[kErrTimeout], book.err_events[kErrFreeTag], book.err_events[kErrBeforeAck],
                unsigned(get_bits(dut_->drop_count, link * 16, 16)));
  }
  if (s_.edge_pct) {
    std::printf("answers that reached the link in the last three cycles before T: %" PRIu64 "\n", edge_answers_);
    if (edge_answers_ < 100) fail("only %" PRIu64 " answers reached the link just before T", edge_answers_);
  }
  if (timeouts_seen_) {
    std::printf("timeout answers: %" PRIu64 ", earliest %" PRId64 " cycles past the timeout, latest %" PRId64
                " cycles %s the bound of 1.25 T + 16 (T = %u)\n",
                timeouts_seen_, worst_early_, std::abs(worst_overrun_), worst_overrun_ > 0 ? "past" : "inside",
                cfg_.timeout);
    const char* kind_name[] = {"read", "write", "far atomic"};
    for (int kind = 0; kind < 3; ++kind) {
      if (worst_overrun_kind_[kind] == INT64_MIN) continue;
      std::printf("  latest %s timeout answer %" PRId64 " cycles %s the bound\n", kind_name[kind],
                  std::abs(worst_overrun_kind_[kind]), worst_overrun_kind_[kind] > 0 ? "past" : "inside");
    }
  }
  if (s_.measure_throughput) {
    // The write target applies to a stream of writes only
    bool write_stream = s_.read_pct == 0 && s_.atomic_pct == 0;
    for (int link = 0; link < kLinks; ++link) {
      const Home& home = homes_[link];
      if (home.first_write >= 0) {
        double busy = double(home.write_cycles) / double(home.last_write - home.first_write + 1);
        std::printf("link %d: write channel busy %.1f%% over %" PRId64 " cycles (%" PRIu64 " writes)\n", link,
                    100.0 * busy, home.last_write - home.first_write + 1, home.write_cycles);
        if (write_stream && busy < 0.85) fail("link %d: write channel busy %.1f%%, below 85%%", link, 100.0 * busy);
      }
      if (home.first_read >= 0) {
        double busy = double(home.read_cycles) / double(home.last_read - home.first_read + 1);
        std::printf("link %d: read channel busy %.1f%% over %" PRId64 " cycles (%" PRIu64 " reads)\n", link,
                    100.0 * busy, home.last_read - home.first_read + 1, home.read_cycles);
      }
    }
    uint64_t events = 0;
    for (auto& entry : ack_latency_histogram_) events += entry.second;
    std::printf("acknowledgement to next write with every tracker busy:");
    for (auto& entry : ack_latency_histogram_) std::printf(" %d cycles x%" PRIu64, entry.first, entry.second);
    std::printf(" (%" PRIu64 " events)\n", events);
    if (write_stream && events == 0) fail("no acknowledgement found every write tracker busy");
  }
}

int Bench::run() {
  if (!s_.script.empty()) build_script();
  // Power-on reset
  reset_asserted_ = true;
  for (int cycle = 0; cycle < 5; ++cycle) tick();
  apply_reset(false);

  std::vector<uint64_t> reset_at;
  if (s_.reset_offsets.empty()) {
    for (int index = 0; index < s_.resets; ++index) {
      reset_at.push_back(3000 + uint64_t(index + 1) * (s_.max_cycles / 4) / (s_.resets + 1) + random_.below(500));
    }
  }
  const size_t reset_count = s_.reset_offsets.empty() ? reset_at.size() : s_.reset_offsets.size();
  size_t next_reset = 0;
  uint64_t quiet_since = 0;

  while (g_cycle < s_.max_cycles) {
    int64_t reset_due = -1;
    if (next_reset < reset_count && s_.reset_offsets.empty()) {
      reset_due = int64_t(reset_at[next_reset]);
    } else if (next_reset < reset_count) {
      const int64_t offset = s_.reset_offsets[next_reset];
      if (offset < 0) {
        reset_due = released_at_ - offset;
      } else if (last_lrst_ >= released_at_) {
        reset_due = last_lrst_ + offset;
      }
    }
    if (reset_due >= 0 && int64_t(g_cycle) == reset_due) {
      apply_reset(true);
      int length = 1 + int(random_.below(6));
      for (int cycle = 0; cycle < length; ++cycle) tick();
      apply_reset(false);
      resets_done_++;
      next_reset++;
    }
    tick();
    if ((g_cycle & 63) == 0) check_deadlines();

    if (issued_ >= s_.requests && next_reset >= reset_count) {
      if (drain_phase_ == 0) drain_phase_ = 1;
      if (quiet()) {
        if (drain_phase_ == 1) {
          drain_phase_ = 2;
          quiet_since = g_cycle;
          // Completions for free tags: counted and reported, never answered
          for (int link = 0; link < kLinks; ++link) {
            for (int index = 0; index < s_.bogus_answers; ++index) {
              int tag = 0;
              do {
                tag = int(random_.below(256));
              } while (homes_[link].tags.count(tag));
              Answer answer = new_answer(random_.percent(50) ? kMsgAck : kMsgData, int64_t(g_cycle) + 2 * index);
              answer.tag = tag;
              homes_[link].answers.push_back(answer);
            }
          }
        } else if (g_cycle > quiet_since + 200) {
          bool pending = false;
          for (const Home& home : homes_) {
            for (const Answer& answer : home.answers) pending |= answer.request == nullptr;
          }
          if (!pending) break;
        }
      }
    }
  }
  // The reports of the last completions sent are still on their way
  for (int cycle = 0; cycle < 16 && g_cycle < s_.max_cycles; ++cycle) tick();

  if (g_cycle >= s_.max_cycles) {
    uint64_t open = 0;
    for (auto& stored : store_) open += !stored->done && !stored->abandoned;
    fail("watchdog: %" PRIu64 " cycles, %" PRIu64 " requests issued, %" PRIu64 " unanswered", g_cycle, issued_, open);
  }

  // Final books
  if (bogus_sent_ != uint64_t(kLinks * s_.bogus_answers)) {
    fail("%" PRIu64 " completions for free tags sent, %d expected", bogus_sent_, kLinks * s_.bogus_answers);
  }
  uint64_t answered = 0;
  for (auto& stored : store_) answered += stored->done && !stored->abandoned;
  for (int link = 0; link < kLinks; ++link) {
    const LinkBook& book = books_[link];
    uint64_t drops = get_bits(dut_->drop_count, link * 16, 16);
    if (drops != homes_[link].drops_expected) {
      fail("link %d: drop count %" PRIu64 ", expected %" PRIu64 " completions before LRST_ACK", link, drops,
           homes_[link].drops_expected);
    }
    if (book.err_events[kErrAnswer] != book.status_answers[kLinkErr] && resets_done_ == 0) {
      fail("link %d: %" PRIu64 " link-error reports for %" PRIu64 " link-error answers", link,
           book.err_events[kErrAnswer], book.status_answers[kLinkErr]);
    }
    if (book.err_events[kErrPoison] != book.status_answers[kPoison] && resets_done_ == 0) {
      fail("link %d: %" PRIu64 " poison reports for %" PRIu64 " poison answers", link, book.err_events[kErrPoison],
           book.status_answers[kPoison]);
    }
    // Timeouts that meet two other errors in one cycle are merged, so there
    // may be fewer reports than answers, but never none for some
    if (resets_done_ == 0
        && (book.err_events[kErrTimeout] > book.status_answers[kTimeout]
            || (book.status_answers[kTimeout] > 0 && book.err_events[kErrTimeout] == 0))) {
      fail("link %d: %" PRIu64 " timeout reports for %" PRIu64 " timeout answers", link,
           book.err_events[kErrTimeout], book.status_answers[kTimeout]);
    }
    const uint64_t free_tag_answers = uint64_t(s_.bogus_answers) + homes_[link].repeats_sent;
    if (book.err_events[kErrFreeTag] != free_tag_answers) {
      fail("link %d: %" PRIu64 " free-tag reports for %" PRIu64 " completions to free tags", link,
           book.err_events[kErrFreeTag], free_tag_answers);
    }
    const Home& home = homes_[link];
    if (!home.hreq_in_link.empty() || !home.hcmp_pending.empty() || !home.hcmp_in_link.empty()) {
      fail("link %d: host messages left in the link: %zu requests, %zu answers", link, home.hreq_in_link.size(),
           home.hcmp_pending.size() + home.hcmp_in_link.size());
    }
    if (home.hreq_sent == 0 || home.hcmp_seen == 0) fail("link %d: no host traffic", link);
    std::printf("link %d: host requests %" PRIu64 " sent, %" PRIu64 " taken, %" PRIu64 " answers on the wire\n",
                link, home.hreq_sent, home.hreq_taken, home.hcmp_seen);
    if (!s_.reset_offsets.empty()) {
      std::printf("link %d: %" PRIu64 " acknowledgements of cut handshakes dropped, %" PRIu64 " lost in a reset\n",
                  link, homes_[link].cut_acks_sent, homes_[link].cut_acks_lost);
      if (homes_[link].cut_acks_sent == 0 || homes_[link].cut_acks_lost == 0) {
        fail("link %d: the resets cut no handshake whose acknowledgement %s", link,
             homes_[link].cut_acks_sent == 0 ? "reached the bridge" : "met the reset");
      }
    }
    if (book.err_events[kErrBeforeAck] > homes_[link].drops_total
        || book.err_events[kErrBeforeAck] + homes_[link].drops_cut_by_reset < homes_[link].drops_total) {
      fail("link %d: %" PRIu64 " before-ack reports for %" PRIu64 " drops, %" PRIu64 " of them just before a reset",
           link, book.err_events[kErrBeforeAck], homes_[link].drops_total, homes_[link].drops_cut_by_reset);
    }
  }
  check_answer_bounds();
  if (s_.script.rfind("aside_write_expiry", 0) == 0) count_requests_ahead_of_writes();
  if (s_.script == "atomic_write_expiry") count_atomic_write_expiry();
  if (s_.script == "key_order_reads") check_key_order_reads();
  std::printf("intake: at most %" PRId64 " requests of one answer class ahead of one per cycle, limit %" PRId64 "\n",
              intake_most_ahead_, int64_t(cfg_.timeout) / 8 - 4);
  report();
  if (!s_.script.empty()) std::printf("far atomics refused after a failed writeback: %" PRIu64 "\n", refused_atomics_);
  std::printf("%s: %" PRIu64 " cycles, %" PRIu64 " requests, %" PRIu64 " answered, %" PRIu64 " resets, %" PRIu64
              " late answers dropped, %d errors\n",
              s_.name.c_str(), g_cycle, issued_, answered, resets_done_, late_drops_expected_, g_errors);
  return g_errors ? 1 : 0;
}

// -----------------------------------------------------------------------------
// Scenarios
// -----------------------------------------------------------------------------
// A home that never fails or loses an answer
void no_faults(Scenario& s) {
  s.err_permille = s.poison_permille = s.wrong_permille = s.lost_permille = s.late_permille = 0;
}

// Credits come back in the next cycle, and the home and slices never stall
void prompt_home(Scenario& s) {
  s.credit_delay = 1;
  s.credit_jitter = 0;
  s.credit_stall_pct = 0;
  s.cmp_idle_pct = 0;
  s.fill_ready_pct = 100;
}

// Requests every cycle against ample credits, and a home that goes silent
// from stall_start, so that requests expire in bulk
void silent_home(Scenario& s, uint32_t timeout, int latency, uint64_t stall_start, uint64_t stall_length) {
  s.timeout = timeout;
  s.latency = latency;
  s.requests = 4000;
  s.request_pct = 100;
  s.stall_start = stall_start;
  s.stall_length = stall_length;
  s.rd_grant = 128;
  s.wr_grant = 128;
  s.credit_jitter = 0;
  s.credit_stall_pct = 0;
  s.fill_ready_pct = 100;
  s.strict_timeout = true;
}

// Fresh lines only, answered without faults under a long timeout
void fresh_lines(Scenario& s) {
  s.stream = true;
  s.read_pct = 0;
  s.atomic_pct = 0;
  no_faults(s);
  s.rd_grant = 64;
  s.wr_grant = 64;
  prompt_home(s);
  s.timeout = 4096;
  s.max_cycles = 200000;
}

bool make_scenario(const std::string& name, Scenario& s) {
  s.name = name;
  if (name == "random") {
    // Few outbound credits, so that the link waits for credits often
    s.rd_grant = 4;
    s.wr_grant = 4;
    return true;
  }
  if (name == "timeout") {
    // Lost and late answers, a home that stalls past the timeout, and a
    // scoreboard that knows every write by its counter
    s.unique_acct = true;
    s.timeout = 600;
    s.requests = 5000;
    s.lost_permille = 40;
    s.late_permille = 40;
    s.stall_start = 20000;
    s.stall_length = 500;
    s.strict_timeout = true;
    s.fill_ready_pct = 100;
    s.hot_pct = 30;
    return true;
  }
  if (name == "repeat_answers") {
    // As above, and some answers, late ones included, come twice in a row.
    // The second of a write answer arrives while the first's lookup frees
    // the tracker, and the second of a read answer finds its tracker free.
    make_scenario("timeout", s);
    s.name = name;
    s.repeat_pct = 5;
    return true;
  }
  if (name == "mass_expiry") {
    // The home goes silent for three timeouts with every tracker busy, so
    // hundreds of requests expire together
    silent_home(s, 600, 400, 6000, 2400);
    s.read_pct = 50;
    s.atomic_pct = 0;
    s.hot_pct = 10;
    return true;
  }
  if (name == "mass_expiry_short") {
    // The same at the smallest timeout, where a tick is four cycles
    silent_home(s, 64, 40, 5000, 400);
    s.jitter = 16;
    s.read_pct = 50;
    s.atomic_pct = 10;
    s.hot_pct = 10;
    return true;
  }
  if (name == "one_link_expiry" || name == "one_link_expiry_mixed") {
    // Every slice feeds link 0 at the smallest timeout, and the home goes
    // silent with the read trackers full, so both slice queues expire at up
    // to two requests per cycle against one answer path per class
    silent_home(s, 64, 40, 3000, 600);
    s.one_link = true;
    s.init_delay = 8;
    s.ack_delay = 16;
    s.jitter = 16;
    s.read_pct = name == "one_link_expiry" ? 100 : 50;
    s.atomic_pct = name == "one_link_expiry" ? 0 : 15;
    no_faults(s);
    s.hot_pct = 0;
    return true;
  }
  if (name == "answer_at_timeout") {
    // Answers reach the link from three cycles before T to two after, while
    // fills back up and other trackers time out, so that an answer taken in
    // time waits behind fills as its tracker's timeout comes due. It must be
    // answered with its own status.
    s.unique_acct = true;
    s.timeout = 400;
    s.requests = 5000;
    s.edge_pct = 70;
    s.lost_permille = 30;
    s.late_permille = 0;
    s.fill_ready_pct = 40;
    s.strict_timeout = true;
    s.hot_pct = 20;
    s.rd_grant = 64;
    s.wr_grant = 64;
    return true;
  }
  if (name == "reset") {
    s.resets = 4;
    s.requests = 8000;
    s.stale_per_reset = 6;
    s.max_cycles = 400000;
    return true;
  }
  if (name == "stale_reset_ack") {
    // After each reset the socket sends the LRST_ACK of the handshake before
    // once more, while the bridge waits for the new one; it must be dropped
    s.resets = 4;
    s.requests = 6000;
    s.stale_per_reset = 2;
    s.replay_reset_ack = true;
    s.max_cycles = 400000;
    return true;
  }
  if (name == "reset_edges") {
    // Resets placed around the handshake: one, two, 300, 509 and 512 cycles
    // after an LRST, so that its acknowledgement, sent at the end of the
    // answer bound, reaches the bridge late in the next quiet period, early
    // in it, or in reset; resets inside the quiet period; and resets with the
    // link up
    s.ack_delay = kLrstAnswerBound;
    s.reset_offsets = {1, -100, 300, 512, -505, 2, 700, 509, -1, 1, 3000};
    s.requests = 4000;
    s.stale_per_reset = 4;
    s.max_cycles = 400000;
    return true;
  }
  if (name == "trackers_held") {
    // Every write is answered only after 1.5 T, so the write trackers stay
    // held past their timeouts and later writes wait for a tracker until
    // they expire unsent
    s.unique_acct = true;
    s.timeout = 600;
    s.requests = 3000;
    s.read_pct = 0;
    s.atomic_pct = 0;
    s.request_pct = 100;
    no_faults(s);
    s.late_permille = 1000;
    s.wr_grant = 200;
    s.credit_jitter = 0;
    s.credit_stall_pct = 0;
    s.strict_timeout = true;
    s.fill_ready_pct = 100;
    s.max_cycles = 400000;
    return true;
  }
  if (name == "no_reset_ack") {
    // The socket answers the link reset at the end of the answer bound, so
    // waiting requests expire unsent
    s.unique_acct = true;
    s.timeout = 400;
    s.ack_delay = kLrstAnswerBound;
    s.requests = 3000;
    s.strict_timeout = true;
    s.fill_ready_pct = 100;
    s.lost_permille = 0;
    s.late_permille = 0;
    return true;
  }
  if (name == "same_line") {
    // A handful of lines, slow answers and few credits, so that requests
    // wait aside behind writes to their line
    s.hot_pct = 90;
    s.hot_lines = 3;
    s.requests = 3000;
    s.max_cycles = 600000;
    s.jitter = 300;
    s.rd_grant = 8;
    s.wr_grant = 8;
    s.lost_permille = 0;
    s.late_permille = 4;
    s.timeout = 3000;
    return true;
  }
  if (name == "aside_ack_sweep" || name == "aside_fence_race" || name == "aside_fence_tick"
      || name == "aside_fence_pair" || name == "aside_fence_once" || name == "aside_full" || name == "aside_reset" || name == "aside_expiry"
      || name == "aside_chains" || name == "aside_write_expiry" || name == "aside_write_expiry_writes"
      || name == "aside_write_expiry_other" || name == "aside_write_expiry_other_slow"
      || name == "aside_write_expiry_head" || name == "aside_write_expiry_both"
      || name == "aside_bound_writes" || name == "aside_bound_behind" || name == "aside_other_writes"
      || name == "key_twin_writes" || name == "key_order_reads" || name == "atomic_write_expiry") {
    // Directed cases of the aside queue, every line on link 0
    s.script = name;
    s.one_link = true;
    s.rounds = 40;
    s.rd_grant = 32;
    s.wr_grant = 32;
    prompt_home(s);
    s.reorder = false;
    s.max_cycles = 200000;
    if (name == "aside_fence_race") s.rounds = 48;
    if (name == "aside_fence_tick") {
      s.timeout = 256;
      s.rounds = 64;
    }
    if (name == "aside_fence_pair") {
      s.timeout = 256;
      s.rounds = 64;
    }
    if (name == "aside_full") s.rounds = 8;
    if (name == "aside_reset") {
      s.rounds = 24;
      s.resets = 3;
    }
    if (name.rfind("aside_write_expiry", 0) == 0) {
      s.unique_acct = true;
      s.timeout = name == "aside_write_expiry_other_slow" ? 256 : 64;
      s.init_delay = 8;
      s.ack_delay = 16;
      s.rd_grant = 4;
      s.strict_timeout = true;
    }
    if (name == "aside_bound_writes" || name == "aside_bound_behind") {
      s.timeout = 8192;
      s.latency = 40;
      s.rounds = name == "aside_bound_writes" ? 32 : 35;
      s.max_cycles = 400000;
    }
    if (name == "aside_other_writes") {
      s.timeout = 8192;
      s.latency = 40;
      s.rounds = 32;
    }
    if (name == "key_order_reads") {
      s.rd_grant = 1;
      s.latency = 40;
      s.rounds = 32;
    }
    if (name == "atomic_write_expiry") {
      s.unique_acct = true;
      s.timeout = 64;
      s.init_delay = 8;
      s.ack_delay = 16;
      s.wr_grant = 128;
      s.strict_timeout = true;
    }
    if (name == "aside_expiry") {
      s.timeout = 64;
      s.init_delay = 8;
      s.ack_delay = 16;
      s.rounds = 6;
      s.rd_grant = 128;
      s.strict_timeout = true;
    }
    return true;
  }
  if (name == "write_stream" || name == "read_stream") {
    // Writes, or reads, to fresh lines split over the sockets, fixed
    // 144-cycle answers
    fresh_lines(s);
    s.requests = 40000;
    if (name == "read_stream") s.read_pct = 100;
    s.jitter = 0;
    s.reorder = false;
    s.measure_throughput = true;
    return true;
  }
  if (name == "reread") {
    // Writes to fresh lines keep every write tracker busy, and some are
    // followed at once by a read of the same line, which must not pass them
    fresh_lines(s);
    s.requests = 20000;
    s.reread_pct = 20;
    s.jitter = 100;
    return true;
  }
  if (name == "late_rewrite") {
    // One line per slice, writes only, many answers past the timeout: each
    // rewrite must wait for the late answer of the write before it
    s.hot_pct = 100;
    s.hot_lines = 1;
    s.read_pct = 10;
    s.atomic_pct = 0;
    s.requests = 1500;
    s.timeout = 600;
    s.late_permille = 300;
    s.lost_permille = 0;
    s.unique_acct = true;
    s.strict_timeout = true;
    s.fill_ready_pct = 100;
    s.max_cycles = 600000;
    return true;
  }
  return false;
}

// -----------------------------------------------------------------------------
// Order of error reports
// -----------------------------------------------------------------------------
// Directed cases in which two or more errors of link 0 arise in one cycle.
// Each error has an answer seen at the ports (the ERR that the home sends, a
// write answer or a fill with timeout status), and the report of a lone error
// follows that answer by a fixed number of cycles for each source. The
// specification gives no such latency, so the smallest seen in the run is
// taken for each source. Every report of every step is then checked against
// the order of the interface specification (Timeouts): one report per cycle,
// the first of the cycle's errors in it, the second held for the next cycle,
// and the rest merged.
enum Source : int {
  kSrcAnswer = 0,
  kSrcHeld = 1,
  kSrcWriteTimeout = 2,
  kSrcReadTimeout = 3,
  kSrcReadExpiry = 4,
  kSrcWriteExpiry = 5,
  kSources = 6
};
const char* kSourceName[kSources] = {"error answer",       "held report",        "write tracker timeout",
                                     "read tracker timeout", "unsent read expiry", "unsent write expiry"};

struct OrderRequest {
  Kind kind = kRead;
  uint64_t line = 0;
  int ctx = 0;
  int issue_at = 0;     // cycles after the link is up
  int answer_at = -1;   // ERR from the home at this cycle after the link is up, or never answered
  int slice = 0;
};

struct OrderStep {
  std::vector<OrderRequest> requests;
};

// What one step showed at the ports
struct OrderRecord {
  bool pushed = false;
  int64_t sent = -1;
  int tag = -1;
  int64_t answer_cycle = -1;  // ERR on the wire, or the timeout answer
  int source = -1;
  int64_t report_cycle = -1;
  int reports = 0;
};

struct OrderReport {
  int64_t cycle;
  int request;
  bool operator==(const OrderReport& other) const { return cycle == other.cycle && request == other.request; }
};

struct OrderRun {
  std::string name;
  OrderStep step;
  std::vector<OrderRecord> records;
  std::vector<OrderReport> reports;
};

class OrderBench {
 public:
  explicit OrderBench(VerilatedContext* context) : context_(context) {
    dut_ = std::make_unique<Vtb_link>(context);
  }
  int run();

 private:
  static constexpr uint32_t kTimeoutCycles = 256;
  static constexpr int kStepCycles = 600;

  void tick();
  void clear_inputs();
  OrderRun run_step(const std::string& name, const OrderStep& step);
  std::vector<OrderReport> predict(const OrderRun& run, const std::array<int64_t, kSources>& latency,
                                   std::set<std::pair<int, int>>* met) const;
  uint64_t line_of(int index, int slice = 0) const {
    return line_for_slice(0x40000ull + uint64_t(index) * 0x100, slice);
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_link> dut_;
  int64_t local_ = 0;  // cycles since the link came up
};

void OrderBench::tick() {
  Vtb_link& dut = *dut_;
  dut.clk = 1;
  dut.eval();
  context_->timeInc(1);
  dut.clk = 0;
  dut.eval();
  g_cycle++;
  local_++;
}

void OrderBench::clear_inputs() {
  Vtb_link& dut = *dut_;
  dut.req_valid = 0;
  dut.fill_ready = field_mask(kSlices);
  dut.cfg_timeout = kTimeoutCycles;
  dut.cfg_map_split = 0;
  dut.cfg_ilv_bit = 6;
  dut.cfg_split_page = 0;
  dut.hreq_valid = 0;
  dut.hcmp_credit = 0;
  dut.inb_hreq_ready = 0;
  dut.inb_hcmp_valid = 0;
  dut.rd_credit = 0;
  dut.wr_credit = 0;
  dut.cmp_valid = 0;
}

OrderRun OrderBench::run_step(const std::string& name, const OrderStep& step) {
  Vtb_link& dut = *dut_;
  OrderRun run;
  run.name = name;
  run.step = step;
  run.records.resize(step.requests.size());

  // Reset, then the link reset handshake with 8 credits of each channel
  clear_inputs();
  dut.rst_n = 0;
  dut.init_done = 0;
  for (int cycle = 0; cycle < 4; ++cycle) tick();
  dut.rst_n = 1;
  int64_t lrst_at = -1;
  for (int cycle = 0; cycle < kLrstAnswerBound + 200 && !get_bits(dut.link_up, 0, 1); ++cycle) {
    clear_inputs();
    dut.init_done = cycle >= 8;
    if (lrst_at >= 0 && cycle == lrst_at + 3) drive_cmp(dut, 0, kMsgLrstAck, 0, Line{8, 8, 6});
    dut.eval();
    if (get_bits(dut.rd_valid, 0, 1) && get_bits(dut.rd_op, 0, 4) == kMsgLrst) {
      lrst_at = cycle;
    }
    tick();
  }
  if (!get_bits(dut.link_up, 0, 1)) {
    fail("%s: link 0 did not come up", name.c_str());
    return run;
  }

  local_ = 0;
  for (; local_ < kStepCycles;) {
    clear_inputs();
    dut.init_done = 1;

    // Each slice offers its requests in order
    std::array<int, kSlices> offer;
    offer.fill(-1);
    for (size_t index = 0; index < step.requests.size(); ++index) {
      const OrderRequest& request = step.requests[index];
      int slice = request.slice;
      if (run.records[index].pushed || offer[slice] >= 0) continue;
      offer[slice] = int(index);
      if (request.issue_at > local_) continue;
      Request offered;
      offered.kind = request.kind;
      offered.line = request.line;
      offered.mask = request.kind == kWrite ? ~0ull : 0;
      offered.ctx = request.ctx;
      offered.acct = int(index) + 1;
      offered.mshr = int(index) + 1;
      set_bits(dut.req_valid, slice, 1, 1);
      drive_request(dut, slice, offered);
    }

    // The home sends ERR for a request at its cycle
    for (size_t index = 0; index < step.requests.size(); ++index) {
      if (step.requests[index].answer_at != local_) continue;
      OrderRecord& record = run.records[index];
      if (record.tag < 0) {
        fail("%s: request %zu not sent by the cycle of its answer", name.c_str(), index);
        continue;
      }
      drive_cmp(dut, 0, kMsgErr, record.tag, Line{});
      record.answer_cycle = local_;
      record.source = kSrcAnswer;
    }
    dut.eval();

    for (int slice = 0; slice < kSlices; ++slice) {
      if (get_bits(dut.req_valid, slice, 1) && get_bits(dut.req_ready, slice, 1)) {
        run.records[offer[slice]].pushed = true;
      }
    }

    // Requests on the wire, matched by kind and line in issue order
    for (int channel = 0; channel < 2; ++channel) {
      bool valid = channel == 0 ? get_bits(dut.rd_valid, 0, 1) : get_bits(dut.wr_valid, 0, 1);
      if (!valid) continue;
      int op = int(channel == 0 ? get_bits(dut.rd_op, 0, 4) : get_bits(dut.wr_op, 0, 4));
      int tag = int(channel == 0 ? get_bits(dut.rd_tag, 0, 8) : get_bits(dut.wr_tag, 0, 8));
      uint64_t line = channel == 0 ? get_bits(dut.rd_line, 0, kLineAddrBits) : get_bits(dut.wr_line, 0, kLineAddrBits);
      Kind kind = channel == 0 ? kRead : kWrite;
      if (op != (channel == 0 ? kMsgRd : kMsgWr)) {
        fail("%s: opcode %d on the %s channel", name.c_str(), op, channel == 0 ? "rd" : "wr");
        continue;
      }
      int found = -1;
      for (size_t index = 0; index < step.requests.size() && found < 0; ++index) {
        if (step.requests[index].kind == kind && step.requests[index].line == line && run.records[index].sent < 0
            && run.records[index].pushed) {
          found = int(index);
        }
      }
      if (found < 0) {
        fail("%s: %s of line %011" PRIx64 " that was not asked for", name.c_str(), channel == 0 ? "read" : "write", line);
        continue;
      }
      run.records[found].sent = local_;
      run.records[found].tag = tag;
    }

    // Answers
    auto answered = [&](int index, int status) {
      OrderRecord& record = run.records[index];
      const OrderRequest& request = step.requests[index];
      if (request.answer_at >= 0) {
        if (status != kLinkErr) fail("%s: request %d failed with ERR answered %s", name.c_str(), index, kStatusName[status]);
        return;
      }
      if (record.answer_cycle >= 0) fail("%s: request %d answered twice", name.c_str(), index);
      if (status != kTimeout) fail("%s: request %d answered %s, expected timeout", name.c_str(), index, kStatusName[status]);
      record.answer_cycle = local_;
      if (request.kind == kWrite) {
        record.source = record.sent >= 0 ? kSrcWriteTimeout : kSrcWriteExpiry;
      } else {
        record.source = record.sent >= 0 ? kSrcReadTimeout : kSrcReadExpiry;
      }
    };
    if (get_bits(dut.ack_valid, 0, 1)) {
      int index = int(get_bits(dut.ack_acct, 0, 6)) - 1;
      if (index < 0 || index >= int(step.requests.size()) || step.requests[index].kind != kWrite) {
        fail("%s: write answer for counter %d", name.c_str(), index + 1);
      } else {
        answered(index, int(get_bits(dut.ack_status, 0, 2)));
      }
    }
    for (int slice = 0; slice < kSlices; ++slice) {
      if (!get_bits(dut.fill_valid, slice, 1)) continue;
      int index = int(get_bits(dut.fill_mshr, slice * 7, 7)) - 1;
      if (index < 0 || index >= int(step.requests.size()) || step.requests[index].kind != kRead
          || step.requests[index].slice != slice) {
        fail("%s: fill for slice %d MSHR %d", name.c_str(), slice, index + 1);
      } else {
        answered(index, int(get_bits(dut.fill_status, slice * 2, 2)));
      }
    }

    // Reports
    for (int link = 0; link < kLinks; ++link) {
      if (!get_bits(dut.err_valid, link, 1)) continue;
      int type = int(get_bits(dut.err_type, link * 4, 4));
      int status = int(get_bits(dut.err_status, link * 2, 2));
      int ctx = int(get_bits(dut.err_ctx, link * 4, 4));
      uint64_t line = get_bits(dut.err_line, link * kLineAddrBits, kLineAddrBits);
      int found = -1;
      for (size_t index = 0; index < step.requests.size(); ++index) {
        if (step.requests[index].ctx == ctx && step.requests[index].line == line) found = int(index);
      }
      if (link != 0 || found < 0) {
        fail("%s: link %d report type %d for context %d line %011" PRIx64 " of no request", name.c_str(), link, type,
             ctx, line);
        continue;
      }
      bool failed = step.requests[found].answer_at >= 0;
      if (type != (failed ? kErrAnswer : kErrTimeout) || status != (failed ? kLinkErr : kTimeout)) {
        fail("%s: report of request %d with type %d status %d", name.c_str(), found, type, status);
      }
      run.records[found].reports++;
      run.records[found].report_cycle = local_;
      run.reports.push_back({local_, found});
    }
    tick();
  }

  for (size_t index = 0; index < step.requests.size(); ++index) {
    if (run.records[index].answer_cycle < 0) fail("%s: request %zu never answered", name.c_str(), index);
    if (run.records[index].reports > 1) fail("%s: request %zu reported %d times", name.c_str(), index, run.records[index].reports);
  }
  return run;
}

// Reports that the specification's order gives, with each error arising at
// its answer plus the latency of its source
std::vector<OrderReport> OrderBench::predict(const OrderRun& run, const std::array<int64_t, kSources>& latency,
                                             std::set<std::pair<int, int>>* met) const {
  std::map<int64_t, std::vector<std::pair<int, int>>> arising;  // cycle -> (source, request)
  for (size_t index = 0; index < run.records.size(); ++index) {
    const OrderRecord& record = run.records[index];
    if (record.source < 0 || record.answer_cycle < 0) continue;
    arising[record.answer_cycle + latency[record.source]].push_back({record.source, int(index)});
  }
  std::vector<OrderReport> reports;
  if (arising.empty()) return reports;
  int held = -1;
  for (int64_t cycle = arising.begin()->first; cycle <= arising.rbegin()->first + 1; ++cycle) {
    std::vector<std::pair<int, int>> candidates;
    if (held >= 0) candidates.push_back({kSrcHeld, held});
    auto found = arising.find(cycle);
    if (found != arising.end()) candidates.insert(candidates.end(), found->second.begin(), found->second.end());
    std::stable_sort(candidates.begin(), candidates.end(),
                     [](const std::pair<int, int>& a, const std::pair<int, int>& b) { return a.first < b.first; });
    for (size_t first = 0; met && first < candidates.size(); ++first) {
      for (size_t second = first + 1; second < candidates.size(); ++second) {
        met->insert({candidates[first].first, candidates[second].first});
      }
    }
    held = candidates.size() > 1 ? candidates[1].second : -1;
    if (!candidates.empty()) reports.push_back({cycle, candidates[0].second});
  }
  return reports;
}

int OrderBench::run() {
  std::vector<OrderRun> runs;
  const uint64_t line_x = line_of(9);

  auto request = [](Kind kind, uint64_t line, int ctx, int issue_at, int answer_at = -1, int slice = 0) {
    OrderRequest r;
    r.slice = slice;
    r.kind = kind;
    r.line = line;
    r.ctx = ctx;
    r.issue_at = issue_at;
    r.answer_at = answer_at;
    return r;
  };

  // Sweep an ERR answer across the report of one request: a first step with
  // the ERR far ahead gives both lone reports, and the sweep then moves the
  // ERR one cycle at a time across the target
  auto sweep = [&](const std::string& name, std::vector<OrderRequest> requests, int target, int early, int from, int to) {
    std::vector<int> failing;
    for (size_t index = 0; index < requests.size(); ++index) {
      if (requests[index].answer_at >= 0) failing.push_back(int(index));
    }
    OrderStep probe{requests};
    for (int index : failing) probe.requests[index].answer_at += early;
    OrderRun first = run_step(name + " probe", probe);
    runs.push_back(first);
    const OrderRecord& lead = first.records[failing[0]];
    const OrderRecord& aim = first.records[target];
    if (lead.report_cycle < 0 || aim.report_cycle < 0) {
      fail("%s: probe step gave no report to aim at", name.c_str());
      return;
    }
    int64_t answer = aim.report_cycle - (lead.report_cycle - lead.answer_cycle);
    for (int offset = from; offset <= to; ++offset) {
      OrderStep step{requests};
      for (int index : failing) step.requests[index].answer_at = int(answer + offset + requests[index].answer_at);
      runs.push_back(run_step(name + " offset " + std::to_string(offset), step));
    }
  };

  // An answer error against each timeout source. answer_at here is the
  // failing request's place in the pair of ERRs, which are one cycle apart.
  sweep("answer vs write timeout", {request(kWrite, line_of(1), 1, 0), request(kRead, line_of(2), 2, 100, 0)}, 0, 130, -3, 3);
  sweep("answer vs read timeout", {request(kRead, line_of(1), 1, 0), request(kWrite, line_of(2), 2, 100, 0)}, 0, 130, -3, 3);
  sweep("answers vs held and write timeouts",
        {request(kWrite, line_of(1), 1, 0), request(kWrite, line_of(2), 2, 1), request(kRead, line_of(3), 3, 100, 0),
         request(kRead, line_of(4), 4, 101, 1)},
        0, 130, -3, 3);
  sweep("answer vs unsent read expiry",
        {request(kWrite, line_x, 1, 0), request(kRead, line_x, 2, 40), request(kRead, line_of(2), 3, 140, 0)}, 1, 170, -3, 3);
  sweep("answer vs unsent write expiry",
        {request(kWrite, line_x, 1, 0), request(kWrite, line_x, 2, 40), request(kRead, line_of(2), 3, 140, 0)}, 1, 170, -3, 3);

  // Timeouts of requests that enter a few cycles apart, so that some expire
  // on the same age tick. Requests to line_x wait behind the first write,
  // which is never answered, and expire unsent. Unsent requests of one class
  // are discarded one per cycle, so a second one meets the timeout of a sent
  // request one cycle later.
  for (int gap = 0; gap <= 3; ++gap) {
    std::string suffix = " gap " + std::to_string(gap);
    runs.push_back(run_step("write vs read timeout" + suffix,
                            {{request(kWrite, line_of(1), 1, 0), request(kRead, line_of(2), 2, gap + 1)}}));
    runs.push_back(run_step("read timeout vs unsent write expiries" + suffix,
                            {{request(kWrite, line_x, 1, 0), request(kRead, line_of(2), 2, 40 - gap),
                              request(kWrite, line_x, 3, 40), request(kWrite, line_x, 4, 41)}}));
    runs.push_back(run_step("write timeout vs unsent read expiries" + suffix,
                            {{request(kWrite, line_x, 1, 0), request(kWrite, line_of(2), 2, 40 - gap),
                              request(kRead, line_x, 3, 40), request(kRead, line_x, 4, 41)}}));
    runs.push_back(run_step("unsent read vs unsent write expiry" + suffix,
                            {{request(kWrite, line_x, 1, 0), request(kRead, line_x, 2, 40),
                              request(kWrite, line_x, 3, 41 + gap)}}));
    runs.push_back(run_step("unsent write vs unsent read expiry" + suffix,
                            {{request(kWrite, line_x, 1, 0), request(kWrite, line_x, 2, 40),
                              request(kRead, line_x, 3, 41 + gap)}}));
    runs.push_back(run_step("unsent reads vs unsent write expiry" + suffix,
                            {{request(kWrite, line_x, 1, 0), request(kRead, line_x, 2, 40),
                              request(kRead, line_x, 3, 41), request(kWrite, line_x, 4, 42 + gap)}}));
    if (kSlices > 1) {
      const uint64_t line_y = line_of(10, 1);
      runs.push_back(run_step("unsent read vs unsent write expiry, two slices" + suffix,
                              {{request(kWrite, line_x, 1, 0), request(kWrite, line_y, 2, 0, -1, 1),
                                request(kRead, line_x, 3, 40), request(kWrite, line_y, 4, 40 + gap, -1, 1)}}));
    }
  }
  if (g_errors) return 1;

  // The latency of each source, from its answer to its report, is the least
  // seen in the run, and must be seen on a lone error
  std::array<int64_t, kSources> latency;
  latency.fill(INT64_MAX);
  for (const OrderRun& run : runs) {
    for (const OrderRecord& record : run.records) {
      if (record.source >= 0 && record.report_cycle >= 0) {
        latency[record.source] = std::min(latency[record.source], record.report_cycle - record.answer_cycle);
      }
    }
  }
  for (int source = 0; source < kSources; ++source) {
    if (source == kSrcHeld) continue;
    if (latency[source] == INT64_MAX) {
      fail("no report of a %s was seen", kSourceName[source]);
      return 1;
    }
    std::printf("%s: report %+" PRId64 " cycles from its answer\n", kSourceName[source], latency[source]);
  }

  std::set<std::pair<int, int>> met;
  for (const OrderRun& run : runs) {
    std::vector<OrderReport> expected = predict(run, latency, &met);
    std::string seen, wanted;
    for (const OrderReport& report : run.reports) seen += " " + std::to_string(report.request) + "@" + std::to_string(report.cycle);
    for (const OrderReport& report : expected) wanted += " " + std::to_string(report.request) + "@" + std::to_string(report.cycle);
    std::printf("%-48s reports%s\n", run.name.c_str(), seen.c_str());
    if (run.reports != expected) fail("%s: reports%s, expected%s", run.name.c_str(), seen.c_str(), wanted.c_str());
  }

  // Every pair of sources that the link can bring together in one cycle
  // must have met. A read timeout and an unsent read expiry never meet,
  // because both answer through the fill path, and the unsent requests of
  // one slice's queue leave one per cycle, so an unsent read and an unsent
  // write meet only on two slices.
  std::vector<std::pair<int, int>> wanted = {
      {kSrcAnswer, kSrcHeld},           {kSrcAnswer, kSrcWriteTimeout},     {kSrcAnswer, kSrcReadTimeout},
      {kSrcAnswer, kSrcReadExpiry},     {kSrcAnswer, kSrcWriteExpiry},      {kSrcHeld, kSrcWriteTimeout},
      {kSrcWriteTimeout, kSrcReadTimeout}, {kSrcWriteTimeout, kSrcReadExpiry}, {kSrcReadTimeout, kSrcWriteExpiry}
  };
  if (kSlices > 1) wanted.push_back({kSrcReadExpiry, kSrcWriteExpiry});
  for (const auto& pair : met) std::printf("met in one cycle: %s, %s\n", kSourceName[pair.first], kSourceName[pair.second]);
  for (const auto& pair : wanted) {
    if (!met.count(pair)) fail("no step brought a %s and a %s together", kSourceName[pair.first], kSourceName[pair.second]);
  }
  std::printf("%zu steps\n", runs.size());
  return g_errors ? 1 : 0;
}

int finish([[maybe_unused]] VerilatedContext* context, int status) {
#if VM_COVERAGE
  context->coveragep()->write(context->coverageFilename());
#endif
  std::printf("%s\n", status ? "FAIL" : "PASS");
  return status;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->assertOn(true);
  std::string test = "random";
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    if (argument.rfind("+test=", 0) == 0) test = argument.substr(6);
    if (argument.rfind("+seed=", 0) == 0) seed = std::strtoull(argument.c_str() + 6, nullptr, 0);
  }
  if (test == "error_order") {
    std::printf("test %s, %d slices, %d links\n", test.c_str(), kSlices, kLinks);
    OrderBench bench(context.get());
    return finish(context.get(), bench.run());
  }
  Scenario scenario;
  if (!make_scenario(test, scenario)) {
    std::fprintf(stderr, "unknown test %s\n", test.c_str());
    return 2;
  }
  std::printf("test %s, seed %" PRIu64 ", %d slices, %d links\n", test.c_str(), seed, kSlices, kLinks);
  Bench bench(scenario, seed, context.get());
  return finish(context.get(), bench.run());
}
