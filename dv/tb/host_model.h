// Reference model of host access: GPU-memory versions per line and the read window
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <unordered_map>
#include <vector>

#include "host_agent.h"

namespace tb {

class Env;

class HostModel {
 public:
  explicit HostModel(Env& env);

  void bridge_reset();

  // Link events
  void request_sent(const HostReqPtr& req);
  void answered(const HostReqPtr& req, const LinkMsg& msg);

  // Master events, from the GPU-memory model
  uint64_t mem_write_issued(uint64_t line, uint64_t strb, const uint8_t* data);
  void mem_write_answered(uint64_t ref, int resp);
  void mem_read_issued(uint64_t line);
  void read_id_reused(int id, uint64_t line, Cycle r_time);

  // End of a test: nothing left behind, and memory holds the expected image
  void check_end();

  uint64_t reads_checked = 0;
  uint64_t writes_checked = 0;
  uint64_t errors_checked = 0;
  uint64_t reads_behind_writes = 0;  // sent while an earlier write of the line on their link had no B
  uint64_t older_reads = 0;  // a read that returned a version before the newest write on the master
  uint64_t lines_compared = 0;
  uint64_t ambiguous_writes = 0;  // same line and bytes at the head of both links

 private:
  struct Line {
    std::vector<HostReqPtr> versions;  // writes in master order
    std::deque<HostReqPtr> reads_waiting;  // HRDs not yet on the master
  };

  void check_fields(const HostReq& req, const LinkMsg& msg);
  void expected_line(uint64_t line, size_t versions, uint8_t* bytes) const;

  Env& env_;
  std::unordered_map<uint64_t, Line> lines_;
  std::deque<HostReqPtr> pending_writes_[kMaxLinks];
  std::map<std::pair<int, uint64_t>, HostReqPtr> last_write_;  // by link and line
  std::unordered_map<uint64_t, HostReqPtr> last_acked_;        // by line
  std::unordered_map<uint64_t, HostReqPtr> issued_;            // by serial
  // By line: the times of its HRD answers, and for each read whose ARID came
  // back, its R and the AR that reused the ID
  std::unordered_map<uint64_t, std::vector<Cycle>> read_answers_;
  std::unordered_map<uint64_t, std::vector<std::pair<Cycle, Cycle>>> reused_reads_;
};

}  // namespace tb
