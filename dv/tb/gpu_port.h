// GPU port driver: AR, AW and W master with R and B backpressure
#pragma once

#include <deque>
#include <map>
#include <vector>

#include "agent.h"
#include "axi_txn.h"

namespace tb {

struct GpuPortConfig {
  int request_pct = 100;   // chance per cycle to present a queued request
  int w_pct = 100;         // chance per cycle to present a W beat
  int r_ready_pct = 100;
  int b_ready_pct = 100;
  int max_outstanding = 256;
  bool w_before_aw = false;  // W beats may lead their AW (AXI4 allows it)
  bool junk_when_idle = true;
};

class GpuPort : public Agent {
 public:
  GpuPort(Env& env, int port);

  void drive(Pins& pins) override;
  void monitor(const Pins& pins) override;
  void bridge_reset() override;

  void push(const TxnPtr& txn);
  bool idle() const;
  int outstanding() const { return outstanding_; }
  int queued() const { return static_cast<int>(ar_queue_.size() + aw_queue_.size()); }
  Cycle oldest_accept() const;

  GpuPortConfig config;
  int index() const { return port_; }

  // Latency records for the measurements
  struct Latency {
    Cycle ar_accept;
    Cycle first_beat;
  };
  std::vector<Latency> read_latencies;
  bool record_latency = false;

 private:
  void check_stable(const Pins& pins);
  void finish(const TxnPtr& txn);

  Env& env_;
  int port_;
  std::deque<TxnPtr> ar_queue_;
  std::deque<TxnPtr> aw_queue_;
  std::deque<TxnPtr> w_queue_;   // writes in AW order, awaiting W beats
  std::map<int, std::deque<TxnPtr>> reads_;    // by ID, in AR order
  std::map<int, std::deque<TxnPtr>> writes_;   // by ID, in AW order
  std::map<int, std::deque<TxnPtr>> atom_rs_;  // atomics awaiting their R, by AWID
  std::map<int, std::deque<TxnPtr>> refused_rs_;  // refused atomics whose R may still come after B
  int outstanding_ = 0;
  bool ar_shown_ = false;
  bool aw_shown_ = false;
  bool w_shown_ = false;
  bool rready_ = false;
  bool bready_ = false;
  RPins last_r_;
  BPins last_b_;
  bool r_held_ = false;
  bool b_held_ = false;
};

}  // namespace tb
