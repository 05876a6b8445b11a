// Random unit tests of the common library against C++ reference models
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_common.h"
#include "verilated.h"

namespace {

uint64_t g_cycle = 0;

// Packed values as little-endian 32-bit words
using Bits = std::vector<uint32_t>;

int word_count(int width) { return (width + 31) / 32; }

void trim(Bits& value, int width) {
  value.resize(word_count(width), 0);
  if (width % 32) value.back() &= (1u << (width % 32)) - 1u;
}

Bits ones(int width) {
  Bits value(word_count(width), 0xffffffffu);
  trim(value, width);
  return value;
}

bool bit_of(const Bits& value, int bit) { return (value[bit / 32] >> (bit % 32)) & 1u; }

void set_bit(Bits& value, int bit) { value[bit / 32] |= 1u << (bit % 32); }

std::string hex(const Bits& value) {
  std::string text;
  char word[16];
  for (auto it = value.rbegin(); it != value.rend(); ++it) {
    std::snprintf(word, sizeof word, "%08x", *it);
    text += word;
  }
  return text;
}

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t below(uint32_t limit) { return static_cast<uint32_t>(engine_() % limit); }
  bool chance(unsigned percent) { return below(100) < percent; }
  Bits bits(int width) {
    Bits value(word_count(width));
    for (auto& word : value) word = static_cast<uint32_t>(engine_());
    trim(value, width);
    return value;
  }
  // Each bit set with the given probability in parts per thousand
  Bits sparse(int width, unsigned per_mille) {
    Bits value(word_count(width), 0);
    for (int bit = 0; bit < width; ++bit)
      if (below(1000) < per_mille) set_bit(value, bit);
    return value;
  }

 private:
  std::mt19937_64 engine_;
};

// Port access for narrow and wide Verilator ports
template <typename T>
std::enable_if_t<std::is_integral<T>::value> put(T& port, const Bits& value) {
  uint64_t word = value.empty() ? 0 : value[0];
  if (value.size() > 1) word |= static_cast<uint64_t>(value[1]) << 32;
  port = static_cast<T>(word);
}

template <typename T>
std::enable_if_t<std::is_integral<T>::value, Bits> get(const T& port, int width) {
  const uint64_t word = port;
  Bits value(word_count(width), 0);
  value[0] = static_cast<uint32_t>(word);
  if (value.size() > 1) value[1] = static_cast<uint32_t>(word >> 32);
  trim(value, width);
  return value;
}

template <std::size_t N>
void put(VlWide<N>& port, const Bits& value) {
  for (std::size_t i = 0; i < N; ++i) port[i] = i < value.size() ? value[i] : 0;
}

template <std::size_t N>
Bits get(const VlWide<N>& port, int width) {
  Bits value(word_count(width), 0);
  for (std::size_t i = 0; i < value.size() && i < N; ++i) value[i] = port[i];
  trim(value, width);
  return value;
}

class Test {
 public:
  explicit Test(std::string name) : name_(std::move(name)) {}
  virtual ~Test() = default;

  virtual void reset() = 0;
  virtual void drive(Random& random, bool in_reset, bool first_after_reset) = 0;
  virtual void before_edge(bool in_reset) = 0;
  virtual void after_edge(bool in_reset) = 0;
  // Fails the test when the stimulus did not reach what the test is about
  virtual void check_exercised() = 0;
  virtual std::string summary() const = 0;

  const std::string& name() const { return name_; }
  int errors() const { return errors_; }
  const std::vector<std::string>& messages() const { return messages_; }

 protected:
  void expect(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    if (condition) return;
    ++errors_;
    if (messages_.size() >= 5) return;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    messages_.push_back("cycle " + std::to_string(g_cycle) + ": " + text);
  }

 private:
  std::string name_;
  int errors_ = 0;
  std::vector<std::string> messages_;
};

// FIFO against a queue. exact_valid demands pop_valid whenever the queue is
// not empty. Otherwise the head must be presented by the third cycle after
// its push, which also fails a FIFO that cannot pop every cycle.
template <typename DataT, typename CountT>
class FifoTest : public Test {
 public:
  struct Ports {
    CData& push_valid;
    CData& push_ready;
    DataT& push_data;
    CData& pop_valid;
    CData& pop_ready;
    DataT& pop_data;
    CountT& count;
    CData& full;
    CData& empty;
  };

  FifoTest(std::string name, Ports ports, int width, int depth, bool exact_valid)
      : Test(std::move(name)), p_(ports), width_(width), depth_(depth), exact_valid_(exact_valid) {}

  void reset() override { queue_.clear(); }

  void drive(Random& random, bool, bool first_after_reset) override {
    if (g_cycle % 700 == 0) {
      static const unsigned kPhases[][2] = {{50, 50}, {90, 20}, {20, 90}, {100, 100}, {80, 60}, {30, 30}};
      const auto& phase = kPhases[random.below(6)];
      push_percent_ = phase[0];
      pop_percent_ = phase[1];
    }
    push_valid_ = first_after_reset || random.chance(push_percent_);
    push_data_ = random.bits(width_);
    p_.push_valid = push_valid_;
    put(p_.push_data, push_data_);
    p_.pop_ready = random.chance(pop_percent_);
  }

  void before_edge(bool in_reset) override {
    const size_t size = queue_.size();
    const Bits count = get(p_.count, 8);
    expect(count[0] == size, "count %u, model %zu", count[0], size);
    expect(p_.full == (size == static_cast<size_t>(depth_)), "full %u with %zu entries", p_.full, size);
    expect(p_.empty == (size == 0), "empty %u with %zu entries", p_.empty, size);
    expect(p_.push_ready == (size < static_cast<size_t>(depth_)), "push_ready %u with %zu entries",
           p_.push_ready, size);
    if (exact_valid_) {
      expect(p_.pop_valid == (size != 0), "pop_valid %u with %zu entries", p_.pop_valid, size);
    } else {
      expect(!p_.pop_valid || size != 0, "pop_valid with no entries");
      expect(p_.pop_valid || size == 0 || g_cycle < queue_.front().cycle + 3,
             "head pushed in cycle %lu not presented", static_cast<unsigned long>(queue_.front().cycle));
    }
    if (p_.pop_valid && size != 0) {
      const Bits data = get(p_.pop_data, width_);
      expect(data == queue_.front().data, "pop_data %s, model %s", hex(data).c_str(),
             hex(queue_.front().data).c_str());
    }
    push_fire_ = !in_reset && push_valid_ && p_.push_ready;
    pop_fire_ = !in_reset && p_.pop_valid && p_.pop_ready;
    if (in_reset) return;
    full_seen_ += size == static_cast<size_t>(depth_);
    empty_seen_ += size == 0;
    both_seen_ += push_fire_ && pop_fire_;
    blocked_seen_ += push_valid_ && !p_.push_ready;
  }

  void after_edge(bool in_reset) override {
    if (in_reset) {
      reset();
      return;
    }
    if (pop_fire_ && !queue_.empty()) {
      queue_.pop_front();
      ++pops_;
    }
    if (push_fire_) {
      queue_.push_back({push_data_, g_cycle});
      ++pushes_;
    }
  }

  void check_exercised() override {
    expect(pushes_ >= 1000 && pops_ >= 1000, "only %lu pushes and %lu pops", pushes_, pops_);
    expect(full_seen_ >= 10 && empty_seen_ >= 10, "full seen %lu, empty seen %lu", full_seen_, empty_seen_);
    // A full FIFO takes no push while it pops, so one entry never does both
    expect(both_seen_ >= (depth_ > 1 ? 100u : 0u) && blocked_seen_ >= 100, "push with pop %lu, blocked push %lu",
           both_seen_, blocked_seen_);
  }

  std::string summary() const override {
    return std::to_string(pushes_) + " pushes, " + std::to_string(full_seen_) + " cycles full";
  }

 private:
  Ports p_;
  int width_;
  int depth_;
  bool exact_valid_;
  struct Entry {
    Bits data;
    uint64_t cycle;
  };

  std::deque<Entry> queue_;
  unsigned push_percent_ = 50;
  unsigned pop_percent_ = 50;
  bool push_valid_ = false;
  Bits push_data_;
  bool push_fire_ = false;
  bool pop_fire_ = false;
  unsigned long pushes_ = 0, pops_ = 0, full_seen_ = 0, empty_seen_ = 0, both_seen_ = 0, blocked_seen_ = 0;
};

// Round-robin arbiter against a pointer model, with a starvation bound and a
// fairness count under saturation
template <int N>
class ArbTest : public Test {
 public:
  struct Ports {
    CData& request;
    CData& advance;
    CData& grant;
  };

  ArbTest(std::string name, Ports ports) : Test(std::move(name)), p_(ports) { reset(); }

  void reset() override {
    last_ = N - 1;
    std::fill(std::begin(waits_), std::end(waits_), 0);
    std::fill(std::begin(held_), std::end(held_), false);
    std::fill(std::begin(window_), std::end(window_), 0);
  }

  void drive(Random& random, bool, bool first_after_reset) override {
    if (g_cycle % 1000 == 0) {
      close_window();
      phase_ = random.below(5);
    }
    unsigned request = 0;
    bool advance = false;
    switch (phase_) {
      case 0:  // dense random
        request = static_cast<unsigned>(random.next());
        advance = random.chance(70);
        break;
      case 1:  // sparse random, advance with no request too
        for (int i = 0; i < N; ++i) request |= random.chance(15) ? 1u << i : 0;
        advance = random.chance(50);
        break;
      case 2:  // saturation
        request = ~0u;
        advance = true;
        break;
      case 3:  // requests held until granted
        for (int i = 0; i < N; ++i) {
          held_[i] = held_[i] || random.chance(30);
          request |= held_[i] ? 1u << i : 0;
        }
        advance = random.chance(60);
        break;
      default:  // stalled grants
        request = static_cast<unsigned>(random.next());
        advance = random.chance(10);
        break;
    }
    if (first_after_reset) request |= 1u;
    request_ = request & ((1u << N) - 1u);
    advance_ = advance;
    p_.request = static_cast<CData>(request_);
    p_.advance = advance_;
  }

  void before_edge(bool in_reset) override {
    unsigned expected = 0;
    int winner = -1;
    for (int step = 1; step <= N && winner < 0; ++step) {
      const int index = (last_ + step) % N;
      if (request_ & (1u << index)) winner = index;
    }
    if (winner >= 0) expected = 1u << winner;
    expect(p_.grant == expected, "request %02x pointer %d: grant %02x, model %02x", request_, last_, p_.grant,
           expected);
    accepted_ = -1;
    if (in_reset || !advance_ || winner < 0) return;
    accepted_ = winner;
    ++grants_;
    ++window_[winner];
    for (int i = 0; i < N; ++i) {
      if (i == winner || !(request_ & (1u << i))) {
        waits_[i] = 0;
      } else {
        ++waits_[i];
        max_wait_ = std::max(max_wait_, waits_[i]);
        expect(waits_[i] < N, "requester %d passed over %d times", i, waits_[i]);
      }
    }
  }

  void after_edge(bool in_reset) override {
    if (in_reset) {
      reset();
      return;
    }
    if (accepted_ >= 0) {
      last_ = accepted_;
      if (phase_ == 3) held_[accepted_] = false;
    }
    for (int i = 0; i < N; ++i)
      if (!(request_ & (1u << i))) waits_[i] = 0;
  }

  void check_exercised() override {
    close_window();
    expect(grants_ >= 1000, "only %lu grants", grants_);
    expect(fair_windows_ >= 1, "no saturation window measured");
    expect(max_wait_ == N - 1, "worst wait %d grants, expected %d to be reached", max_wait_, N - 1);
  }

  std::string summary() const override {
    return std::to_string(grants_) + " grants, worst wait " + std::to_string(max_wait_) + ", " +
           std::to_string(fair_windows_) + " fair windows";
  }

 private:
  // Under saturation every requester gets the same share within one grant
  void close_window() {
    if (phase_ == 2) {
      const auto [low, high] = std::minmax_element(std::begin(window_), std::end(window_));
      expect(*high - *low <= 1, "saturated shares differ by %lu", *high - *low);
      ++fair_windows_;
    }
    std::fill(std::begin(window_), std::end(window_), 0);
  }

  Ports p_;
  int last_ = N - 1;
  unsigned phase_ = 0;
  unsigned request_ = 0;
  bool advance_ = false;
  int accepted_ = -1;
  int waits_[N] = {};
  bool held_[N] = {};
  unsigned long window_[N] = {};
  int max_wait_ = 0;
  unsigned long grants_ = 0, fair_windows_ = 0;
};

// Single-port RAM against an array. Unwritten words are unknown and skipped.
template <typename AddressT, typename DataT>
class RamSpTest : public Test {
 public:
  struct Ports {
    CData& enable;
    CData& write_enable;
    AddressT& address;
    DataT& write_data;
    DataT& read_data;
  };

  RamSpTest(std::string name, Ports ports, int depth, int width, Random& random)
      : Test(std::move(name)), p_(ports), depth_(depth), width_(width), value_(depth), known_(depth, false) {
    for (auto& address : hot_) address = random.below(depth_);
  }

  void reset() override {}

  void drive(Random& random, bool, bool) override {
    enable_ = random.chance(80);
    write_ = random.chance(45);
    address_ = random.chance(50) ? hot_[random.below(6)] : random.below(depth_);
    data_ = random.bits(width_);
    p_.enable = enable_;
    p_.write_enable = write_;
    put(p_.address, Bits{address_});
    put(p_.write_data, data_);
  }

  void before_edge(bool) override {
    check_read_ = enable_ && !write_ && known_[address_];
    if (check_read_) expected_ = value_[address_];
    if (enable_ && write_) {
      value_[address_] = data_;
      known_[address_] = true;
      ++writes_;
    }
  }

  void after_edge(bool) override {
    if (!check_read_) return;
    const Bits data = get(p_.read_data, width_);
    expect(data == expected_, "address %u: read %s, model %s", read_address_(), hex(data).c_str(),
           hex(expected_).c_str());
    ++reads_;
  }

  void check_exercised() override {
    const auto known = std::count(known_.begin(), known_.end(), true);
    expect(reads_ >= 1000, "only %lu reads checked", reads_);
    expect(known == depth_, "only %ld of %d words written", static_cast<long>(known), depth_);
  }

  std::string summary() const override {
    return std::to_string(reads_) + " reads checked, " + std::to_string(writes_) + " writes";
  }

 private:
  uint32_t read_address_() const { return address_; }

  Ports p_;
  int depth_;
  int width_;
  std::vector<Bits> value_;
  std::vector<bool> known_;
  uint32_t hot_[6] = {};
  bool enable_ = false, write_ = false, check_read_ = false;
  uint32_t address_ = 0;
  Bits data_, expected_;
  unsigned long reads_ = 0, writes_ = 0;
};

// 1R1W RAM with a bit mask against an array with a known-bit mask per word.
// A read of the word written in the same cycle must return the old contents.
template <typename AddressT, typename DataT>
class Ram1r1wTest : public Test {
 public:
  struct Ports {
    CData& read_enable;
    AddressT& read_address;
    DataT& read_data;
    CData& write_enable;
    AddressT& write_address;
    DataT& write_data;
    DataT& write_mask;
  };

  Ram1r1wTest(std::string name, Ports ports, int depth, int width, Random& random)
      : Test(std::move(name)),
        p_(ports),
        depth_(depth),
        width_(width),
        value_(depth, Bits(word_count(width), 0)),
        known_(depth, Bits(word_count(width), 0)) {
    for (auto& address : hot_) address = random.below(depth_);
  }

  void reset() override {}

  void drive(Random& random, bool, bool) override {
    read_ = random.chance(70);
    write_ = random.chance(60);
    read_address_ = random.chance(50) ? hot_[random.below(6)] : random.below(depth_);
    write_address_ = random.chance(15)   ? read_address_
                     : random.chance(50) ? hot_[random.below(6)]
                                         : random.below(depth_);
    data_ = random.bits(width_);
    const unsigned kind = random.below(10);
    mask_ = kind < 4 ? ones(width_) : kind < 8 ? random.bits(width_) : random.sparse(width_, 30);
    p_.read_enable = read_;
    put(p_.read_address, Bits{read_address_});
    p_.write_enable = write_;
    put(p_.write_address, Bits{write_address_});
    put(p_.write_data, data_);
    put(p_.write_mask, mask_);
  }

  void before_edge(bool) override {
    check_read_ = false;
    if (read_) {
      expected_ = value_[read_address_];
      expected_known_ = known_[read_address_];
      check_read_ = std::any_of(expected_known_.begin(), expected_known_.end(), [](uint32_t w) { return w; });
      collision_ = write_ && write_address_ == read_address_;
    }
    if (write_) {
      Bits& word = value_[write_address_];
      Bits& known = known_[write_address_];
      for (size_t i = 0; i < word.size(); ++i) {
        word[i] = (word[i] & ~mask_[i]) | (data_[i] & mask_[i]);
        known[i] |= mask_[i];
      }
      ++writes_;
    }
  }

  void after_edge(bool) override {
    if (!check_read_) return;
    const Bits data = get(p_.read_data, width_);
    bool same = true;
    for (size_t i = 0; i < data.size(); ++i) same = same && ((data[i] ^ expected_[i]) & expected_known_[i]) == 0;
    expect(same, "address %u%s: read %s, model %s under %s", read_address_, collision_ ? " (written now)" : "",
           hex(data).c_str(), hex(expected_).c_str(), hex(expected_known_).c_str());
    ++reads_;
    collisions_ += collision_;
  }

  void check_exercised() override {
    expect(reads_ >= 1000, "only %lu reads checked", reads_);
    expect(collisions_ >= 100, "only %lu same-address reads checked", collisions_);
    for (int address = 0; address < depth_; ++address)
      if (known_[address] != ones(width_)) {
        expect(false, "word %d never fully written", address);
        break;
      }
  }

  std::string summary() const override {
    return std::to_string(reads_) + " reads checked, " + std::to_string(collisions_) + " same-address";
  }

 private:
  Ports p_;
  int depth_;
  int width_;
  std::vector<Bits> value_;
  std::vector<Bits> known_;
  uint32_t hot_[6] = {};
  bool read_ = false, write_ = false, check_read_ = false, collision_ = false;
  uint32_t read_address_ = 0, write_address_ = 0;
  Bits data_, mask_, expected_, expected_known_;
  unsigned long reads_ = 0, writes_ = 0, collisions_ = 0;
};

// Find-first-set against a bit scan
template <typename VectorT, typename IndexT>
class FfsTest : public Test {
 public:
  struct Ports {
    VectorT& vector;
    IndexT& index;
    CData& found;
  };

  FfsTest(std::string name, Ports ports, int width) : Test(std::move(name)), p_(ports), width_(width), hits_(width) {}

  void reset() override {}

  void drive(Random& random, bool, bool) override {
    switch (random.below(6)) {
      case 0:
        vector_ = random.bits(width_);
        break;
      case 1:
        vector_ = random.sparse(width_, 20);
        break;
      case 2:
        vector_ = Bits(word_count(width_), 0);
        break;
      case 3: {  // one bit, with noise above it
        const int bit = random.below(width_);
        vector_ = random.bits(width_);
        for (int low = 0; low < bit; ++low) vector_[low / 32] &= ~(1u << (low % 32));
        set_bit(vector_, bit);
        break;
      }
      default:
        vector_ = Bits(word_count(width_), 0);
        set_bit(vector_, random.below(width_));
        break;
    }
    put(p_.vector, vector_);
  }

  void before_edge(bool) override {
    int first = -1;
    for (int bit = 0; bit < width_ && first < 0; ++bit)
      if (bit_of(vector_, bit)) first = bit;
    const uint32_t index = get(p_.index, 8)[0];
    expect(p_.found == (first >= 0), "vector %s: found %u", hex(vector_).c_str(), p_.found);
    if (first >= 0) {
      expect(index == static_cast<uint32_t>(first), "vector %s: index %u, model %d", hex(vector_).c_str(), index,
             first);
      ++hits_[first];
    } else {
      ++empties_;
    }
    ++vectors_;
  }

  void after_edge(bool) override {}

  void check_exercised() override {
    const auto missing = std::count(hits_.begin(), hits_.end(), 0ul);
    expect(missing == 0, "%ld index values never produced", static_cast<long>(missing));
    expect(empties_ >= 10, "only %lu empty vectors", empties_);
  }

  std::string summary() const override {
    return std::to_string(vectors_) + " vectors, every index produced";
  }

 private:
  Ports p_;
  int width_;
  Bits vector_;
  std::vector<unsigned long> hits_;
  unsigned long vectors_ = 0, empties_ = 0;
};

// Reset synchronizers: output low at once on assertion, high after exactly
// STAGES rising edges once released
class ResetSyncTest : public Test {
 public:
  explicit ResetSyncTest(Vtb_common& top) : Test("reset_sync"), top_(top) {}

  void reset() override {}

  void drive(Random& random, bool, bool) override {
    if (!top_.sync_rst_n) {
      if (random.chance(30)) {
        top_.sync_rst_n = 1;
        ++releases_;
      }
    } else if (random.chance(2)) {
      top_.sync_rst_n = 0;
      edges_ = 0;
    }
  }

  void before_edge(bool) override { check("before edge"); }

  void after_edge(bool) override {
    if (top_.sync_rst_n) edges_ = std::min(edges_ + 1, 4);
    check("after edge");
  }

  // Assertion between edges, while the clock is high
  void assert_between_edges(Vtb_common& top, Random& random) {
    if (!top.sync_rst_n || !random.chance(1)) return;
    top.sync_rst_n = 0;
    top.eval();
    edges_ = 0;
    ++async_asserts_;
    check("asynchronous assertion");
  }

  void check_exercised() override {
    expect(releases_ >= 20 && async_asserts_ >= 20, "only %lu releases, %lu mid-cycle assertions", releases_,
           async_asserts_);
  }

  std::string summary() const override {
    return std::to_string(releases_) + " releases, " + std::to_string(async_asserts_) + " mid-cycle assertions";
  }

 private:
  void check(const char* where) {
    expect(top_.sync2_rst_n == (edges_ >= 2), "%s: 2-stage output %u after %d edges", where, top_.sync2_rst_n, edges_);
    expect(top_.sync3_rst_n == (edges_ >= 3), "%s: 3-stage output %u after %d edges", where, top_.sync3_rst_n, edges_);
  }

  Vtb_common& top_;
  int edges_ = 0;
  unsigned long releases_ = 0, async_asserts_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) {
    if (*arg) cycles = std::strtoull(arg + 8, nullptr, 0);
  }
  // Random start state, and assertion failures counted rather than fatal
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  context->fatalOnError(false);

  auto top = std::make_unique<Vtb_common>(context.get(), "tb");
  Vtb_common& t = *top;
  Random random(seed);

  ResetSyncTest* reset_sync = nullptr;
  std::vector<std::unique_ptr<Test>> tests;
  tests.emplace_back(new FifoTest<SData, CData>(
      "fifo_flop_16x6",
      {t.fifo_flop_push_valid, t.fifo_flop_push_ready, t.fifo_flop_push_data, t.fifo_flop_pop_valid,
       t.fifo_flop_pop_ready, t.fifo_flop_pop_data, t.fifo_flop_count, t.fifo_flop_full, t.fifo_flop_empty},
      16, 6, true));
  tests.emplace_back(new FifoTest<VlWide<3>, CData>(
      "fifo_ram_72x40",
      {t.fifo_ram_push_valid, t.fifo_ram_push_ready, t.fifo_ram_push_data, t.fifo_ram_pop_valid,
       t.fifo_ram_pop_ready, t.fifo_ram_pop_data, t.fifo_ram_count, t.fifo_ram_full, t.fifo_ram_empty},
      72, 40, false));
  tests.emplace_back(new FifoTest<CData, CData>(
      "fifo_flop_8x1",
      {t.fifo_one_push_valid, t.fifo_one_push_ready, t.fifo_one_push_data, t.fifo_one_pop_valid,
       t.fifo_one_pop_ready, t.fifo_one_pop_data, t.fifo_one_count, t.fifo_one_full, t.fifo_one_empty},
      8, 1, true));
  tests.emplace_back(new FifoTest<CData, CData>(
      "fifo_ram_8x2",
      {t.fifo_two_push_valid, t.fifo_two_push_ready, t.fifo_two_push_data, t.fifo_two_pop_valid,
       t.fifo_two_pop_ready, t.fifo_two_pop_data, t.fifo_two_count, t.fifo_two_full, t.fifo_two_empty},
      8, 2, false));
  tests.emplace_back(new ArbTest<5>("rr_arb_5", {t.arb5_request, t.arb5_advance, t.arb5_grant}));
  tests.emplace_back(new ArbTest<8>("rr_arb_8", {t.arb8_request, t.arb8_advance, t.arb8_grant}));
  tests.emplace_back(new RamSpTest<CData, QData>(
      "ram_sp_flop_48x40",
      {t.sp_flop_enable, t.sp_flop_write_enable, t.sp_flop_address, t.sp_flop_write_data, t.sp_flop_read_data}, 48,
      40, random));
  tests.emplace_back(new RamSpTest<SData, VlWide<16>>(
      "ram_sp_macro_512x512",
      {t.sp_macro_enable, t.sp_macro_write_enable, t.sp_macro_address, t.sp_macro_write_data, t.sp_macro_read_data},
      512, 512, random));
  tests.emplace_back(new Ram1r1wTest<CData, IData>(
      "ram_1r1w_flop_32x24",
      {t.rf_flop_read_enable, t.rf_flop_read_address, t.rf_flop_read_data, t.rf_flop_write_enable,
       t.rf_flop_write_address, t.rf_flop_write_data, t.rf_flop_write_mask},
      32, 24, random));
  tests.emplace_back(new Ram1r1wTest<CData, VlWide<10>>(
      "ram_1r1w_macro_64x320",
      {t.rf_macro_read_enable, t.rf_macro_read_address, t.rf_macro_read_data, t.rf_macro_write_enable,
       t.rf_macro_write_address, t.rf_macro_write_data, t.rf_macro_write_mask},
      64, 320, random));
  tests.emplace_back(new Ram1r1wTest<CData, VlWide<4>>(
      "ram_1r1w_macro_200x100",
      {t.rf_rows_read_enable, t.rf_rows_read_address, t.rf_rows_read_data, t.rf_rows_write_enable,
       t.rf_rows_write_address, t.rf_rows_write_data, t.rf_rows_write_mask},
      200, 100, random));
  tests.emplace_back(new FfsTest<VlWide<4>, CData>("ffs_128", {t.ffs128_vector, t.ffs128_index, t.ffs128_found}, 128));
  tests.emplace_back(new FfsTest<CData, CData>("ffs_5", {t.ffs5_vector, t.ffs5_index, t.ffs5_found}, 5));
  reset_sync = new ResetSyncTest(t);
  tests.emplace_back(reset_sync);

  // Reset at the start and a few times under traffic
  uint64_t reset_until = 4;
  // Falling resets from a random start, so the asynchronous resets see an edge
  t.clk = 0;
  t.rst_n = 1;
  t.sync_rst_n = 1;
  t.eval();
  t.rst_n = 0;
  t.sync_rst_n = 0;
  t.eval();
  bool was_in_reset = true;
  for (g_cycle = 0; g_cycle < cycles; ++g_cycle) {
    if (g_cycle > reset_until && random.below(20000) == 0) reset_until = g_cycle + random.below(3);
    const bool in_reset = g_cycle <= reset_until;
    const bool first_after_reset = was_in_reset && !in_reset;
    was_in_reset = in_reset;

    t.clk = 0;
    t.rst_n = !in_reset;
    for (auto& test : tests) {
      if (in_reset) test->reset();
      test->drive(random, in_reset, first_after_reset);
    }
    t.eval();
    context->timeInc(1);
    for (auto& test : tests) test->before_edge(in_reset);

    t.clk = 1;
    t.eval();
    context->timeInc(1);
    for (auto& test : tests) test->after_edge(in_reset);
    reset_sync->assert_between_edges(t, random);
    if (context->gotFinish()) break;
  }
  t.final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  // A run cut short by an assertion leaves every test unfinished
  const bool finished = g_cycle == cycles;
  int passed = 0;
  int failed = 0;
  for (auto& test : tests) {
    if (finished) {
      test->check_exercised();
    } else if (test->errors() == 0) {
      ++failed;
      std::printf("FAIL %s: run stopped at cycle %lu\n", test->name().c_str(), static_cast<unsigned long>(g_cycle));
      continue;
    }
    if (test->errors() == 0) {
      ++passed;
      std::printf("PASS %s: %s\n", test->name().c_str(), test->summary().c_str());
    } else {
      ++failed;
      std::printf("FAIL %s: %d errors\n", test->name().c_str(), test->errors());
      for (const auto& message : test->messages()) std::printf("  %s\n", message.c_str());
    }
  }
  if (context->errorCount() == 0 && finished) {
    ++passed;
    std::printf("PASS assertions: none failed\n");
  } else {
    ++failed;
    std::printf("FAIL assertions: %d failed\n", context->errorCount());
  }
  std::printf("seed %lu, %lu cycles\n", static_cast<unsigned long>(seed), static_cast<unsigned long>(g_cycle));
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
