// Random scoped traffic on every GPU port and the scope-operation port
#pragma once

#include <cstdint>
#include <vector>

#include "axi_txn.h"
#include "scope_port.h"

namespace tb {

class Env;

struct TrafficConfig {
  std::vector<uint64_t> lines;  // lines the accesses start in
  uint32_t port_mask = 0xF;
  std::vector<int> contexts;    // empty: every context of the build
  // Mix, in percent of requests
  int load_pct = 45;
  int store_pct = 45;
  int sys_load_pct = 5;
  int sys_store_pct = 5;
  int atomic_pct = 0;           // device and system scope
  int bad_pct = 0;              // fields that must be refused
  int lock_pct = 2;
  // Bursts
  int burst_pct = 30;           // more than one beat
  int max_len = 15;
  int narrow_pct = 30;
  int wrap_pct = 10;
  int fixed_pct = 5;
  int strobe_hole_pct = 30;
  uint64_t gpu_lane_mask = ~uint64_t{0};  // bytes of a line the GPU may store
  int id_count = 16;
  int outstanding = 24;          // per port
  // Scope operations, per thousand cycles
  int release_permille = 4;
  int all_release_permille = 1;
  int acquire_permille = 3;
  int rel_acq_permille = 1;
  int device_op_permille = 1;
  int sop_outstanding = 4;
};

class Traffic {
 public:
  Traffic(Env& env, const TrafficConfig& config);

  void tick();
  void stop() { enabled_ = false; }
  void start() { enabled_ = true; }

  TxnPtr random_access(int port);
  uint64_t issued = 0;
  uint64_t ops = 0;

 private:
  int pick_ctx();
  Env& env_;
  TrafficConfig config_;
  bool enabled_ = true;
  std::vector<int> pending_;  // per port, queued but not accepted
};

}  // namespace tb
