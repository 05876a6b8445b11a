// GPU memory behind the host-access master, with the master's AXI4 checks
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <unordered_map>
#include <vector>

#include "agent.h"

namespace tb {

struct GmemConfig {
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int ar_ready_pct = 100;
  int b_valid_pct = 100;  // chance per cycle to present a due B
  int r_valid_pct = 100;
  int min_latency = 2;    // handshake to the earliest answer
  int max_latency = 2;
  bool reorder = true;    // due answers of different IDs go out in random order
  bool hold = false;      // accept requests and answer none
  int hold_leak = 0;      // answers still given while held, counted down
  int sample_at_accept_pct = 50;  // a read takes its data at AR, else when R is presented
  std::map<uint64_t, int> error_lines;  // line to its fixed answer other than OKAY
};

class GmemModel : public Agent {
 public:
  explicit GmemModel(Env& env);

  void drive(Pins& pins) override;
  void monitor(const Pins& pins) override;
  void bridge_reset() override;

  uint8_t byte_at(uint64_t line, int offset) const;
  // Answers for nothing outstanding: an R of a free ID, a B of any ID
  void stray_r(int id) { stray_rs_.push_back(id); }
  void stray_b(int id) { stray_bs_.push_back(id); }
  bool read_id_busy(int id) const;
  uint64_t strays_taken = 0;
  const std::unordered_map<uint64_t, std::vector<uint8_t>>& image() const { return image_; }
  int answer_for(uint64_t line) const;
  bool idle() const { return reads_.empty() && writes_.empty() && w_early_.empty(); }
  int outstanding() const { return outstanding_; }

  GmemConfig config;
  int peak_outstanding = 0;
  uint64_t ar_count = 0;
  uint64_t aw_count = 0;
  uint64_t r_count = 0;
  uint64_t b_count = 0;
  Cycle last_request = 0;  // last AR or AW handshake

 private:
  struct Read {
    uint64_t order;
    int id;
    uint64_t line;
    Cycle due;
    bool sampled;
    uint8_t data[kGmemBytes];
  };
  struct Write {
    uint64_t order;
    int id;
    uint64_t line;
    Cycle aw_time;
    bool have_w;
    uint8_t data[kGmemBytes];
    uint64_t strb;
    Cycle due;
    bool applied;
    uint64_t ref;  // the host write the reference model matched it to
  };
  struct WBeat {
    uint8_t data[kGmemBytes];
    uint64_t strb;
  };

  uint8_t* line_bytes(uint64_t line);
  Cycle latency();
  void apply(Write& write);
  void check_stable(const Pins& pins);
  void check_request(const GmemAxPins& ax, bool write);
  int pick_read();
  int pick_write();

  Env& env_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> image_;
  std::vector<Read> reads_;
  std::vector<Write> writes_;  // in AW order
  std::deque<WBeat> w_early_;  // W beats ahead of their AW
  std::map<int, std::pair<uint64_t, Cycle>> last_r_;  // by ARID: line and R handshake of its latest read
  std::deque<int> stray_rs_;
  std::deque<int> stray_bs_;
  uint64_t order_ = 0;
  int outstanding_ = 0;

  // Channel state this cycle
  bool awready_ = false;
  bool wready_ = false;
  bool arready_ = false;
  bool r_shown_ = false;
  bool b_shown_ = false;
  uint64_t r_order_ = 0;
  uint64_t b_order_ = 0;
  GmemPins last_;  // previous cycle, for the stability rules
};

inline bool answer_failed(int resp) { return resp == kRespSlverr || resp == kRespDecerr; }

// Initial GPU memory, a fixed function of the address unlike the host image
inline uint8_t gmem_initial_byte(uint64_t byte_addr) {
  uint64_t x = (byte_addr ^ 0x5DEECE66Dull) * 0xD6E8FEB86659FD93ull;
  x ^= x >> 31;
  return static_cast<uint8_t>(x);
}

}  // namespace tb
