// Home agent of one CPU socket: memory image, answers, credits and link reset
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "agent.h"

namespace tb {

// How the home answers one request
struct AnswerPlan {
  enum Kind { kNormal, kErr, kPoison, kLost } kind = kNormal;
  int extra_delay = 0;
  bool apply = true;  // a write answered with ERR, or never answered, may or may not land
};

struct HomeConfig {
  int latency = 144;          // request arrival to answer departure
  int jitter = 0;             // extra random delay per answer, so answers reorder
  int rd_credits = 32;        // granted in LRST_ACK
  int wr_credits = 32;
  int hcmp_credits = 8;
  int credit_pct = 100;       // chance per cycle that a freed credit goes back
  int hcmp_credit_pct = 100;  // the same for the CPU's host-completion buffer
  int lrst_ack_delay = 16;  // at most the answer bound
  // A repeat of the latest LRST_ACK, sent while the bridge initialises after
  // a reset
  bool stale_ack = false;
  // Injected faults, in parts per thousand of requests
  int rd_err_permille = 0;
  int rd_poison_permille = 0;
  int rd_lost_permille = 0;
  int wr_err_permille = 0;
  int wr_poison_permille = 0;
  int wr_lost_permille = 0;
  int atom_err_permille = 0;
  int err_apply_pct = 50;
  bool answer_random_order = false;  // pick among due answers at random
  bool no_read_beside_write = false;  // a write may pass unanswered reads of its line (Tags)
};

class HomeAgent : public Agent {
 public:
  HomeAgent(Env& env, int link);

  void drive(Pins& pins) override;
  void monitor(const Pins& pins) override;
  void bridge_reset() override;

  // Memory image
  uint8_t read_byte(uint64_t byte_addr) const;
  void cpu_write(uint64_t line, uint64_t mask, const uint8_t* data);
  const uint8_t* line_data(uint64_t line);
  bool has_line(uint64_t line) const { return image_.count(line) != 0; }

  bool up() const { return up_ && !awaiting_lrst_; }
  bool idle() const { return answers_.empty(); }
  int outstanding() const { return static_cast<int>(open_.size()); }
  void send_spurious(int op, int tag);

  HomeConfig config;
  std::function<void(const LinkMsg&, AnswerPlan&)> plan_hook;
  std::function<void(const LinkMsg&)> arrival_hook;
  std::function<void(const LinkMsg&)> hcmp_hook;  // host completions, to the CPU agent
  std::function<void(const LinkMsg&)> answer_hook;  // each answer as it leaves on cmp

  // Activity, for the measurements
  struct Activity {
    uint64_t rd = 0;
    uint64_t wr = 0;
    uint64_t data = 0;
    Cycle first_wr = kNever;
    Cycle last_wr = 0;
    // WR alone, without the far atomics that share its channel
    uint64_t masked_writes = 0;
    Cycle first_masked_write = kNever;
    Cycle last_masked_write = 0;
    Cycle first_rd = kNever;
    Cycle last_rd = 0;
    std::vector<Cycle> rd_times;  // kept while record_times is set
  } activity;
  bool record_times = false;
  void clear_activity() { activity = Activity(); }
  uint64_t reads_beside_writes = 0;  // writes that met an unanswered read of their line
  uint64_t drops_sent = 0;     // answers sent between a bridge reset and LRST
  // Answers and stale LRST_ACKs that the bridge must count in DROP_COUNT,
  // because they reached it after its logic left reset
  uint64_t drops_counted = 0;
  uint64_t stale_acks_sent = 0;
  uint64_t cut_acks_sent = 0;  // LRST_ACKs of a handshake cut short by a bridge reset
  bool handshake_open() const { return lrst_pending_ && !awaiting_lrst_; }
  Cycle lrst_ack_due() const { return lrst_ack_due_; }  // of the open handshake
  Cycle lrst_ack_sent = kNever;  // of the latest handshake

 private:
  struct Open {
    LinkMsg msg;
    Cycle arrived;
    bool answered;
  };
  struct Answer {
    Cycle due;
    uint64_t order;
    LinkMsg msg;
    int request_op;
    int request_ctx;
    uint64_t request_operand;  // of an ATOM
    Cycle arrived;
  };

  void arrive(const LinkMsg& msg, int channel);
  void answer_sent(const Answer& answer);
  uint8_t* image_line(uint64_t line);

  Env& env_;
  int link_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> image_;
  std::unordered_set<uint64_t> poisoned_;
  std::map<int, Open> open_;  // by tag
  std::vector<Answer> answers_;
  uint64_t answer_order_ = 0;

  // Credits, as the home sees them
  bool up_ = false;
  bool awaiting_lrst_ = true;  // the bridge was reset and has not sent LRST yet
  bool lrst_pending_ = false;
  Cycle lrst_ack_due_ = 0;
  int cmp_grant_ = 0;
  int cmp_credits_ = 0;      // held by the home for its answers
  int bridge_credits_[3] = {};  // rd, wr, hcmp held by the bridge
  int credit_backlog_[3] = {};  // freed buffer slots not yet returned
  bool credit_out_[3] = {};
  enum CmpKind { kCmpNone, kCmpLrstAck, kCmpSpurious, kCmpAnswer, kCmpStaleAck };
  bool lrst_seen_ = false;
  bool stale_pending_ = false;
  Cycle stale_due_ = 0;
  bool cmp_out_ = false;
  CmpKind cmp_kind_ = kCmpNone;
  uint64_t cmp_order_ = 0;
  LinkMsg cmp_msg_;
  std::vector<LinkMsg> spurious_;
};

}  // namespace tb
