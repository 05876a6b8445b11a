// Random scoped traffic with backpressure, link faults and resets
#include <functional>

#include "env.h"
#include "traffic.h"

namespace tb {

namespace {

// Lines spread over a few pages of every link, and a hot set that shares cache sets
std::vector<uint64_t> spread_lines(Random& rng, int count) {
  std::vector<uint64_t> lines;
  for (int index = 0; index < count; ++index) lines.push_back(0x200000 + rng.below(4096));
  return lines;
}

std::vector<uint64_t> conflict_lines(int sets, int per_set) {
  // Same set and slice, different tags, so every set overflows and evicts.
  // Odd sets sit on the other link of the large build.
  std::vector<uint64_t> lines;
  for (int set = 0; set < sets; ++set)
    for (int way = 0; way < per_set; ++way)
      lines.push_back(0x300000 + static_cast<uint64_t>(set) * 0x80 + static_cast<uint64_t>(set & 1) * 0x40 +
                      (static_cast<uint64_t>(way) << 15));
  return lines;
}

void drain_and_flush(Env& env, Traffic& traffic) {
  traffic.stop();
  env.wait_idle(400000);
  env.cpu.config.write_pct = 0;
  SopPtr flush = env.release(0, true);
  env.wait(flush, 100000);
  env.wait_idle(100000);
}

void run_traffic(Env& env, Traffic& traffic, Cycle cycles) {
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  env.run(cycles);
  drain_and_flush(env, traffic);
  env.note("%llu requests, %llu scope operations", static_cast<unsigned long long>(traffic.issued),
           static_cast<unsigned long long>(traffic.ops));
}

// The GPU stores the low 48 bytes of each line, the CPU the high 16
constexpr uint64_t kGpuLanes = 0x0000FFFFFFFFFFFFull;

TrafficConfig device_config(Env& env) {
  TrafficConfig config;
  config.lines = spread_lines(env.rng, 96);
  config.sys_load_pct = 0;
  config.sys_store_pct = 0;
  config.gpu_lane_mask = kGpuLanes;
  return config;
}

void false_sharing(Env& env, const TrafficConfig& config, int write_pct) {
  env.cpu.config.lines = config.lines;
  env.cpu.config.lane_mask = ~config.gpu_lane_mask;
  env.cpu.config.write_pct = write_pct;
}

// The CPU stays off the GPU's lines
constexpr int kNoCpuStores = -1;

// Device traffic as adjust changes it, with CPU stores to the same lines at
// cpu_write_pct, then the drain
void run_device_traffic(Env& env, Cycle cycles, int cpu_write_pct,
                        const std::function<void(TrafficConfig&)>& adjust = nullptr) {
  TrafficConfig config = device_config(env);
  if (adjust) adjust(config);
  if (cpu_write_pct != kNoCpuStores) false_sharing(env, config, cpu_write_pct);
  Traffic traffic(env, config);
  run_traffic(env, traffic, cycles);
}

}  // namespace

TOP_TEST(top_random_device, 400000) {
  env.start();
  run_device_traffic(env, 40000, 2);
}

TOP_TEST(top_random_mixed, 400000) {
  env.start();
  run_device_traffic(env, 40000, 2, [](TrafficConfig& config) {
    config.sys_load_pct = 8;
    config.sys_store_pct = 8;
    config.bad_pct = 3;
  });
}

TOP_TEST(top_random_evict, 400000) {
  env.start();
  run_device_traffic(env, 40000, 2, [](TrafficConfig& config) {
    config.lines = conflict_lines(4, 14);
    config.sys_load_pct = 4;
    config.sys_store_pct = 4;
  });
}

TOP_TEST(top_random_hot, 400000) {
  env.start();
  run_device_traffic(env, 30000, 3, [](TrafficConfig& config) {
    config.lines = {0x280000, 0x280001, 0x280040, 0x280041};
    config.sys_load_pct = 5;
    config.sys_store_pct = 5;
    config.release_permille = 10;
    config.acquire_permille = 6;
  });
}

TOP_TEST(top_random_backpressure, 400000) {
  env.start();
  for (auto& port : env.gpu) {
    port->config.request_pct = 60;
    port->config.w_pct = 50;
    port->config.r_ready_pct = 30;
    port->config.b_ready_pct = 25;
  }
  env.sop.config.cmpl_ready_pct = 30;
  env.sop.config.request_pct = 50;
  for (auto& agent : env.home) {
    agent->config.credit_pct = 35;
    agent->config.jitter = 300;
    agent->config.answer_random_order = true;
  }
  run_device_traffic(env, 40000, 2, [](TrafficConfig& config) {
    config.sys_load_pct = 6;
    config.sys_store_pct = 6;
  });
}

TOP_TEST(top_random_w_first, 400000) {
  env.start();
  for (auto& port : env.gpu) {
    port->config.w_before_aw = true;
    port->config.request_pct = 40;
  }
  run_device_traffic(env, 20000, kNoCpuStores, [](TrafficConfig& config) { config.sys_store_pct = 6; });
}

TOP_TEST(top_random_link_errors, 400000) {
  env.start();
  for (auto& agent : env.home) {
    agent->config.rd_err_permille = 15;
    agent->config.rd_poison_permille = 10;
    agent->config.wr_err_permille = 15;
    agent->config.wr_poison_permille = 10;
    agent->config.jitter = 100;
  }
  run_device_traffic(env, 40000, 2, [](TrafficConfig& config) {
    config.sys_load_pct = 6;
    config.sys_store_pct = 6;
  });
}

TOP_TEST(top_random_lost_answers, 600000) {
  env.start();
  for (auto& agent : env.home) {
    agent->config.rd_lost_permille = 3;
    agent->config.wr_lost_permille = 3;
  }
  run_device_traffic(env, 60000, kNoCpuStores, [](TrafficConfig& config) { config.sys_store_pct = 4; });
}

// Resets at random points of the traffic, each followed by more traffic
TOP_TEST(top_random_reset, 600000) {
  env.start();
  TrafficConfig config = device_config(env);
  config.sys_load_pct = 5;
  config.sys_store_pct = 5;
  false_sharing(env, config, 2);
  Traffic traffic(env, config);
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  for (int round = 0; round < 4; ++round) {
    env.run(3000 + env.rng.below(6000));
    env.note("reset under traffic, round %d", round);
    env.assert_reset();
    env.run(1 + env.rng.below(6));
    env.release_reset();
    env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake after reset");
  }
  env.run(8000);
  drain_and_flush(env, traffic);
}

TOP_TEST(top_random_large_ids, 400000) {
  env.start();
  run_device_traffic(env, 20000, kNoCpuStores, [](TrafficConfig& config) {
    config.id_count = 128;
    config.outstanding = 120;
    config.burst_pct = 10;
  });
}

TOP_TEST(top_random_atomics, 400000) {
  env.start();
  run_device_traffic(env, 30000, 1, [](TrafficConfig& config) {
    config.atomic_pct = 15;
    config.sys_load_pct = 5;
    config.sys_store_pct = 5;
  });
}

}  // namespace tb
