// CPU side of one link's host access: HRD and HWR out on hreq, answers on hcmp
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "agent.h"

namespace tb {

struct HostReq {
  uint64_t serial = 0;
  int link = 0;
  int tag = -1;
  bool write = false;
  uint64_t line = 0;
  uint64_t mask = 0;
  uint8_t data[kLineBytes] = {};
  Cycle queued = kNever;
  Cycle sent = kNever;
  Cycle answered = kNever;
  int answer_op = 0;
  bool done = false;
  bool abandoned = false;  // cut off by a reset
  int junk_op = 0;         // another opcode on hreq, which the bridge drops

  // Reference model state
  int version = -1;  // writes: place among the line's writes on the master
  bool b_seen = false;
  int b_resp = 0;
  Cycle b_time = kNever;
  std::vector<std::shared_ptr<HostReq>> must_see;  // reads: writes the data must include
};
using HostReqPtr = std::shared_ptr<HostReq>;

struct HostConfig {
  int issue_pct = 0;            // chance per cycle of a new random request
  int read_pct = 50;
  int full_mask_pct = 30;
  int empty_mask_pct = 2;
  int max_open = 256;           // tags in use
  std::vector<uint64_t> lines;  // lines the random requests use
};

class HostAgent : public Agent {
 public:
  HostAgent(Env& env, int link);

  void drive(Pins& pins) override;
  void monitor(const Pins& pins) override;
  void bridge_reset() override;

  HostReqPtr read(uint64_t line);
  HostReqPtr write(uint64_t line, uint64_t mask, const uint8_t* data);
  HostReqPtr random_request();
  void junk(int op);
  void drop_queue() { queue_.clear(); }
  void answer(const LinkMsg& msg);

  bool idle() const { return queue_.empty() && open_.empty(); }
  int open() const { return static_cast<int>(open_.size()); }
  int credits() const { return credits_; }
  int granted() const { return granted_; }

  HostConfig config;
  uint64_t reads_sent = 0;
  uint64_t writes_sent = 0;
  uint64_t answers = 0;
  uint64_t errors_answered = 0;

 private:
  int free_tag();

  Env& env_;
  int link_;
  std::deque<HostReqPtr> queue_;
  std::map<int, HostReqPtr> open_;  // by tag
  HostReqPtr sending_;
  bool granted_seen_ = false;
  int granted_ = 0;
  int credits_ = 0;
};

}  // namespace tb
