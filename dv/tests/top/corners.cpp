// Corner cases of the requirements and message-passing litmus runs
#include "helpers.h"
#include "traffic.h"

namespace tb {

namespace {

// One line in each of the 64 groups of each slice, `per_group` deep
std::vector<uint64_t> lines_in_every_group(uint64_t base, int per_group) {
  std::vector<uint64_t> lines;
  for (int depth = 0; depth < per_group; ++depth)
    for (int group = 0; group < 64; ++group)
      for (int slice = 0; slice < kSlices; ++slice) {
        uint64_t line = base + (static_cast<uint64_t>(group) * 8 + static_cast<uint64_t>(depth)) * kSlices;
        if (line_slice(line) != slice) line ^= 1;
        lines.push_back(line);
      }
  return lines;
}

}  // namespace

// A line the scan has passed is written again, and must go home with this
// release or the next one
TOP_TEST(top_rewrite_behind_scan, 400000) {
  env.start();
  const std::vector<uint64_t> lines = lines_in_every_group(0x900000, 4);
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < lines.size(); ++index)
    stores.push_back(env.store(static_cast<int>(index) % kPorts, lines[index] * kLineBytes,
                               pattern(48, static_cast<int>(index)), 1));
  env.wait_all(stores);

  std::vector<uint64_t> flushed;
  for (auto& agent : env.home)
    agent->arrival_hook = [&flushed](const LinkMsg& msg) {
      if (msg.op == kMsgWr) flushed.push_back(msg.line_addr);
    };
  SopPtr first = env.release(1);
  env.run_until([&] { return flushed.size() >= lines.size() / 3; }, 20000, "a third of the pass");

  // Behind the scan pointer, and ahead of it
  stores.clear();
  for (size_t index = 0; index < 32; ++index)
    stores.push_back(env.store(static_cast<int>(index) % kPorts, flushed[index] * kLineBytes + 8, pattern(16, 500 + static_cast<int>(index)), 1));
  for (size_t index = 0; index < 16; ++index)
    stores.push_back(env.store(static_cast<int>(index) % kPorts, lines[lines.size() - 1 - index] * kLineBytes + 4,
                               pattern(8, 600 + static_cast<int>(index)), 1));
  env.wait_all(stores);
  env.wait(first, 50000);
  expect_status(env, first, kStatusOk, "release during which lines were written again");
  SopPtr second = env.release(1);
  env.wait(second, 50000);
  expect_status(env, second, kStatusOk, "release of the lines written again");
  env.wait(env.acquire(2));
  std::vector<TxnPtr> loads;
  for (size_t index = 0; index < 32; ++index) loads.push_back(env.load(0, flushed[index] * kLineBytes, 64, 2));
  env.wait_all(loads);
  full_flush(env);
}

// Reset in the middle of a release pass: the release never completes, and the
// bridge serves the first requests after reset from what reached home
TOP_TEST(top_reset_during_flush, 400000) {
  env.start();
  const std::vector<uint64_t> lines = lines_in_every_group(0xA00000, 3);
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < lines.size(); ++index)
    stores.push_back(env.store(static_cast<int>(index) % kPorts, lines[index] * kLineBytes,
                               pattern(64, static_cast<int>(index)), 2));
  env.wait_all(stores);
  int writes = 0;
  for (auto& agent : env.home)
    agent->arrival_hook = [&writes](const LinkMsg& msg) {
      if (msg.op == kMsgWr) ++writes;
    };
  SopPtr release = env.release(2);
  env.run_until([&] { return writes >= 60; }, 20000, "60 writes of the pass");
  env.assert_reset();
  env.run(3);

  // Requests wait at the ports from the first cycle after reset
  TxnPtr load = env.load(0, lines[0] * kLineBytes, 64, 2);
  TxnPtr store = env.store(kPorts - 1, lines[1] * kLineBytes, pattern(64, 99), 3);
  env.release_reset();
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake");
  env.wait(load);
  env.wait(store);
  if (!release->abandoned || release->done) env.error("the release in flight at reset completed");
  std::vector<TxnPtr> loads;
  for (size_t index = 0; index < lines.size(); index += 5) loads.push_back(env.load(0, lines[index] * kLineBytes, 64, 4));
  env.wait_all(loads);
  expect_status(env, env.release(3), kStatusOk, "release after reset");
  full_flush(env);
}

// Partly dirty lines keep their dirty bytes through generation wraps, and
// every other byte is fetched again after each acquire
TOP_TEST(top_generation_wrap_partial, 600000) {
  env.start();
  std::vector<uint64_t> lines;
  for (int index = 0; index < 8; ++index) lines.push_back(0xB00000 + static_cast<uint64_t>(index) * 129);
  for (size_t index = 0; index < lines.size(); ++index)
    env.wait(env.store(0, lines[index] * kLineBytes, pattern(16, static_cast<int>(index)), 1));
  for (uint64_t line : lines) env.wait(env.load(1 % kPorts, line * kLineBytes, 64, 1));
  for (int round = 0; round < 40; ++round) {
    const uint64_t line = lines[static_cast<size_t>(round) % lines.size()];
    env.cpu.write(line * kLineBytes + 48, pattern(16, 100 + round));
    env.wait(env.acquire(1), 50000);
    env.wait(env.load(round % kPorts, line * kLineBytes, 64, 1));
    if (round % 7 == 3) env.wait(env.store(0, line * kLineBytes + 20, pattern(4, round), 1));
  }
  full_flush(env);
}

// A system-scope atomic to a line another context dirtied: the dirty bytes go
// home first, and the far atomic sees them
TOP_TEST(top_sys_atomic_dirty_line, 200000) {
  env.start();
  const uint64_t line = 0xB80000;
  std::vector<int> order;
  for (auto& agent : env.home)
    agent->arrival_hook = [&order, line](const LinkMsg& msg) {
      if (msg.line_addr == line && (msg.op == kMsgWr || msg.op == kMsgAtom)) order.push_back(msg.op);
    };
  env.wait(env.store(0, line * kLineBytes, pattern(32, 1), 1));
  TxnPtr atomic = env.atomic(1 % kPorts, line * kLineBytes + 8, kAtomAdd, 8, 0x100, 0, 2, kScopeSystem, 201);
  env.wait(atomic);
  expect_okay(env, atomic, "system-scope atomic");
  if (order.size() < 2 || order[0] != kMsgWr || order[1] != kMsgAtom)
    env.error("the dirty bytes did not reach home ahead of the far atomic (%zu messages)", order.size());
  env.wait(env.load(0, line * kLineBytes, 64, 1));
  TxnPtr device = env.atomic(0, line * kLineBytes + 16, kAtomXor, 4, 0xFF00FF00u, 0, 1, kScopeDevice, 202);
  env.wait(device);
  expect_okay(env, device, "device-scope atomic");
  full_flush(env);
}

// A write of a release pass answered with poison
TOP_TEST(top_poison_during_flush, 200000) {
  env.start();
  std::vector<TxnPtr> stores;
  for (int index = 0; index < 100; ++index)
    stores.push_back(env.store(index % kPorts, (0xC00000 + static_cast<uint64_t>(index) * 3) * kLineBytes, pattern(64, index), 1));
  env.wait_all(stores);
  int writes = 0;
  for (auto& agent : env.home)
    agent->plan_hook = [&writes](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgWr && ++writes == 40) plan.kind = AnswerPlan::kPoison;
    };
  SopPtr release = env.release(1);
  env.wait(release, 20000);
  expect_status(env, release, kStatusPoison, "release with a poisoned write");
  SopPtr next = env.release(1);
  env.wait(next, 20000);
  expect_status(env, next, kStatusOk, "next release");

  // A poisoned fill is refused to its load
  const uint64_t line = 0xC80000;
  bool poisoned = false;
  for (auto& agent : env.home)
    agent->plan_hook = [&poisoned, line](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgRd && msg.line_addr == line && !poisoned) {
        plan.kind = AnswerPlan::kPoison;
        poisoned = true;
      }
    };
  TxnPtr load = env.load(0, line * kLineBytes, 64, 2);
  env.wait(load);
  if (load->beats.empty() || load->beats[0].resp != kRespSlverr) env.error("a poisoned fill was not answered SLVERR");
  full_flush(env);
}

// A release flushes a line whose fill is still outstanding: its write must
// wait for the read to be answered
TOP_TEST(top_link_write_after_read, 100000) {
  env.start();
  const uint64_t line = 0xC90000;
  bool delayed = false;
  for (auto& agent : env.home)
    agent->plan_hook = [&delayed, line](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgRd && msg.line_addr == line && !delayed) {
        plan.extra_delay = 400;
        delayed = true;
      }
    };
  env.wait(env.store(0, line * kLineBytes, pattern(16, 1), 1));
  TxnPtr load = env.load(kPorts - 1, line * kLineBytes, 64, 2);
  env.run_until([&] { return delayed; }, 2000, "the fill request");
  SopPtr release = env.release(1);
  env.wait(load);
  env.wait(release);
  expect_status(env, release, kStatusOk, "release during the fill");
  full_flush(env);
}

// Completions for trackers that hold no request are dropped, and the link
// goes on in step
TOP_TEST(top_spurious_completions, 200000) {
  env.start();
  env.wait(env.store(0, line_on_link(0, 60) * kLineBytes, pattern(64, 1), 1));
  env.wait(env.load(0, line_on_link(0, 61) * kLineBytes, 64, 1));
  env.wait_idle();
  env.run(300);
  for (auto& agent : env.home) {
    agent->send_spurious(kMsgAck, 0x85);
    agent->send_spurious(kMsgData, 0x07);
    agent->send_spurious(kMsgErr, 0x90);
    agent->send_spurious(kMsgPoison, 0x01);
  }
  env.run(100);
  TrafficConfig config;
  config.sys_store_pct = 5;
  Traffic traffic(env, config);
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  env.run(6000);
  traffic.stop();
  full_flush(env);
}

// Message passing from the GPU to a CPU: data on both sockets, release, then a
// flag written through on each socket. A CPU that sees flag k must see data k
// on both sockets.
TOP_TEST(top_litmus_gpu_to_cpu, 400000) {
  env.start();
  const uint64_t data[2] = {line_on_link(0, 40) * kLineBytes, line_on_link(kLinks - 1, 44) * kLineBytes + 8};
  const uint64_t flags[2] = {line_on_link(kLinks - 1, 41) * kLineBytes + 60, line_on_link(0, 45) * kLineBytes + 2};
  for (uint64_t addr : data) env.wait(env.store(0, addr, filled(48, 0), 1));
  env.wait(env.release(1));
  for (uint64_t flag : flags) env.wait(env.store(0, flag, filled(1, 0), 1, kScopeSystem));
  uint64_t observations = 0;
  env.per_cycle.push_back([&] {
    for (uint64_t flag : flags) {
      const uint8_t seen = env.cpu.read(flag);
      if (!seen) continue;
      ++observations;
      for (uint64_t addr : data)
        for (int offset = 0; offset < 48; ++offset) {
          const uint8_t byte = env.cpu.read(addr + static_cast<uint64_t>(offset));
          if (byte < seen || byte >= 40) {
            env.error("CPU saw flag %d at %#" PRIx64 " with data byte %#" PRIx64 " at %d", seen, flag,
                      addr + static_cast<uint64_t>(offset), byte);
            return;
          }
        }
    }
  });
  for (int round = 1; round < 40; ++round) {
    const uint8_t value = static_cast<uint8_t>(round);
    std::vector<TxnPtr> stores;
    for (int index = 0; index < 2; ++index)
      stores.push_back(env.store((round + index) % kPorts, data[index], filled(48, value), round % kContexts));
    env.wait_all(stores);
    SopPtr release = env.release(round % kContexts);
    env.wait(release);
    expect_status(env, release, kStatusOk, "release of the data");
    for (int index = 0; index < 2; ++index)
      env.wait(env.store((round + 1 + index) % kPorts, flags[(round + index) % 2], filled(1, value), round % kContexts,
                         kScopeSystem));
    if (round % 4 == 0) env.run(env.rng.below(200));
  }
  env.note("%llu flag observations", static_cast<unsigned long long>(observations));
  full_flush(env);
}

// Message passing from a CPU to the GPU: data on both sockets, then a flag on
// each socket, in the home images. A GPU that sees flag k and then acquires
// must read data k on both sockets.
TOP_TEST(top_litmus_cpu_to_gpu, 400000) {
  env.start();
  const uint64_t data[2] = {line_on_link(kLinks - 1, 42) * kLineBytes, line_on_link(0, 46) * kLineBytes + 16};
  const uint64_t flags[2] = {line_on_link(0, 43) * kLineBytes + 4, line_on_link(kLinks - 1, 47) * kLineBytes + 33};
  for (uint64_t addr : data) env.cpu.write(addr, filled(48, 0));
  for (uint64_t flag : flags) env.cpu.write(flag, filled(1, 0));
  env.wait(env.acquire(2));
  int version = 0;
  Cycle next_write = env.now + 50;
  env.per_cycle.push_back([&] {
    if (env.now < next_write || version >= 60) return;
    ++version;
    for (uint64_t addr : data) env.cpu.write(addr, filled(48, static_cast<uint8_t>(version)));
    for (uint64_t flag : flags) env.cpu.write(flag, filled(1, static_cast<uint8_t>(version)));
    next_write = env.now + 150 + env.rng.below(300);
  });
  // The GPU keeps the data lines cached between rounds
  for (uint64_t addr : data) env.wait(env.load(0, addr, 48, 2));
  int last_seen[2] = {0, 0};
  int rounds = 0;
  while ((last_seen[0] < 60 || last_seen[1] < 60) && rounds < 4000) {
    ++rounds;
    const int which = rounds % 2;
    const int ctx = (2 + rounds) % kContexts;
    const bool system_flag = (rounds / 2) % 2 == 0;
    if (!system_flag) env.wait(env.acquire(ctx));
    const uint64_t flag = flags[which];
    TxnPtr flag_load = env.load(rounds % kPorts, flag, 1, ctx, system_flag ? kScopeSystem : kScopeDevice);
    env.wait(flag_load);
    if (flag_load->beats.empty()) break;
    const int seen = flag_load->beats[0].data[flag % kBeatBytes];
    if (seen < last_seen[which]) env.error("flag %d went back from %d to %d", which, last_seen[which], seen);
    if (seen <= last_seen[which]) continue;
    last_seen[which] = seen;
    env.wait(env.acquire(ctx));
    for (int index = 0; index < 2; ++index) {
      TxnPtr data_load = env.load((rounds + 1 + index) % kPorts, data[index], 48, ctx);
      env.wait(data_load);
      const uint64_t low = data[index] % kBeatBytes;
      for (int offset = 0; offset < 48 && data_load->beats.size() >= 2; ++offset) {
        const uint64_t lane = low + static_cast<uint64_t>(offset);
        const int byte = data_load->beats[static_cast<size_t>(lane / kBeatBytes)].data[lane % kBeatBytes];
        if (byte < seen || byte > 60) {
          env.error("GPU saw flag %d and then data byte %d of socket %d at %d", seen, offset, home_link(data[index] >> 6), byte);
          break;
        }
      }
    }
  }
  env.note("%d rounds, last flags %d and %d", rounds, last_seen[0], last_seen[1]);
  if (last_seen[0] < 60 || last_seen[1] < 60) env.error("the GPU saw only flags %d and %d of 60", last_seen[0], last_seen[1]);
  full_flush(env);
}

}  // namespace tb
