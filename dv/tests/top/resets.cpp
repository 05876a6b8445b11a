// Resets of the bridge at every phase of its start and its run
#include "helpers.h"
#include "traffic.h"

namespace tb {

namespace {

constexpr uint64_t kResetRegion = 0x1300000;

enum class Phase { kTraffic, kInitWalk, kHandshake, kQuiet };

const char* phase_name(Phase phase) {
  switch (phase) {
    case Phase::kTraffic:
      return "under traffic";
    case Phase::kInitWalk:
      return "during the init walk";
    case Phase::kHandshake:
      return "between LRST and LRST_ACK";
    default:
      return "with the bridge quiet";
  }
}

// Requests queued while rst_n is low, so that each is presented in the first
// cycle its port can take it
struct FirstAccesses {
  ApbPtr held;  // in progress when rst_n falls
  uint32_t mask = 0;
  TxnPtr load;
  TxnPtr store;
  SopPtr release;
  std::vector<HostReqPtr> host;
  uint64_t drops_before[kMaxLinks] = {};
};

void reset_with_accesses(Env& env, FirstAccesses& first, int round) {
  first.mask = static_cast<uint32_t>(1 + round % 15);
  first.held = env.apb.write(BTH_IRQ_MASK, first.mask);
  for (int link = 0; link < kLinks; ++link) first.drops_before[link] = env.home[static_cast<size_t>(link)]->drops_counted;
  for (auto& agent : env.host) agent->drop_queue();
  env.assert_reset();
  env.run(2 + static_cast<Cycle>(round % 3));

  const uint64_t line = kResetRegion + 0x100 + static_cast<uint64_t>(round) * 4;
  first.load = env.load(0, line * kLineBytes, 64, 1);
  first.store = env.store(kPorts - 1, (line + 1) * kLineBytes, pattern(64, round), 1);
  first.release = env.release(2);
  first.host.clear();
  for (int link = 0; link < kLinks; ++link) {
    const uint64_t host_line = kResetRegion + 0x800 + static_cast<uint64_t>(round) * 8 + static_cast<uint64_t>(link);
    if (round % 2) {
      const std::vector<uint8_t> data = pattern(kLineBytes, 50 + round);
      first.host.push_back(env.host[static_cast<size_t>(link)]->write(host_line, ~uint64_t{0}, data.data()));
    } else {
      first.host.push_back(env.host[static_cast<size_t>(link)]->read(host_line));
    }
  }
  env.release_reset();
}

void check_first_accesses(Env& env, const FirstAccesses& first, const char* phase) {
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake after reset");

  // APB: the access held through reset is taken on the third edge
  if (!first.held->done || first.held->done_time != env.reset_released + 3 || first.held->slverr)
    env.error("reset %s: the APB write held through reset ended at cycle %" PRIu64 " (PSLVERR %d), expected %" PRIu64,
              phase, first.held->done_time, first.held->slverr, env.reset_released + 3);
  env.ctrl.expect(BTH_IRQ_MASK, ~0u, first.mask, "IRQ_MASK written by the access held through reset");

  // GPU ports and the scope-operation port: taken when ready first rises
  env.wait(first.load);
  env.wait(first.store);
  env.wait(first.release);
  expect_okay(env, first.load, "first load after reset");
  expect_okay(env, first.store, "first store after reset");
  expect_status(env, first.release, kStatusOk, "first release after reset");
  for (const TxnPtr& txn : {first.load, first.store})
    if (txn->accepted < env.reset_released + kInitCycles)
      env.error("reset %s: a GPU request was accepted %" PRIu64 " cycles after reset, before the init walk ended",
                phase, txn->accepted - env.reset_released);

  // Host requests: sent in the cycle after LRST_ACK, answered like any other
  env.run_until(
      [&] {
        for (const HostReqPtr& req : first.host)
          if (!req->done && !req->abandoned) return false;
        return true;
      },
      20000, "the first host requests after reset");
  for (int link = 0; link < kLinks; ++link) {
    const HostReqPtr& req = first.host[static_cast<size_t>(link)];
    const Cycle allowed = env.home[static_cast<size_t>(link)]->lrst_ack_sent;
    if (req->sent != allowed + 1)
      env.error("reset %s: link %d's first host request went out at cycle %" PRIu64 ", LRST_ACK was at %" PRIu64,
                phase, link, req->sent, allowed);
    if (!req->done || req->answer_op != (req->write ? kMsgHwrAck : kMsgHrdData))
      env.error("reset %s: link %d's first host request answered %s", phase, link, link_op_name(req->answer_op));
  }

  // Completions and stale acknowledgements that arrived after the logic left
  // reset and before LRST_ACK are counted
  uint32_t drops = 0;
  uint64_t total = 0;
  for (int link = 0; link < kLinks; ++link) {
    const uint64_t count = env.home[static_cast<size_t>(link)]->drops_counted - first.drops_before[link];
    drops |= static_cast<uint32_t>(std::min<uint64_t>(count, 0xFFFF)) << (16 * link);
    total += count;
  }
  env.note("reset %s: %llu completions dropped before LRST_ACK", phase, static_cast<unsigned long long>(total));
  env.ctrl.expect(BTH_DROP_COUNT, ~0u, drops, "DROP_COUNT after reset");
  if (total) env.ctrl.expect(BTH_ERR_INFO, 0xF, 5, "ERR_INFO type after drops before LRST_ACK");
}

}  // namespace

// A reset under traffic, one during the init walk, one between LRST and
// LRST_ACK and one of a quiet bridge. After each, an APB write held through
// reset, a load, a store and a release queued in reset, and a host request per
// link are all taken in the first cycle they can be.
TOP_TEST(top_reset_phases, 300000) {
  env.start();
  env.ctrl.check_pready = true;
  env.apb.hold_through_reset = true;
  for (auto& agent : env.home) agent->config.lrst_ack_delay = 200;
  TrafficConfig config;
  for (uint64_t line = 0; line < 96; ++line) config.lines.push_back(kResetRegion + line);
  config.sys_load_pct = 5;
  config.sys_store_pct = 5;
  Traffic traffic(env, config);
  traffic.stop();
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  for (auto& agent : env.home) agent->config.latency = 400;

  const Phase phases[] = {Phase::kTraffic, Phase::kInitWalk, Phase::kHandshake, Phase::kQuiet};
  int round = 0;
  for (Phase phase : phases) {
    FirstAccesses first;
    switch (phase) {
      case Phase::kTraffic:
        traffic.start();
        env.run(3000);
        traffic.stop();
        break;
      case Phase::kInitWalk:
        env.assert_reset();
        env.run(3);
        env.release_reset();
        env.run(200);
        break;
      case Phase::kHandshake: {
        env.assert_reset();
        env.run(3);
        env.release_reset();
        env.run_until(
            [&] {
              for (auto& agent : env.home)
                if (!agent->handshake_open()) return false;
              return true;
            },
            kInitCycles + 200, "LRST at every home");
        env.run(50);
        break;
      }
      case Phase::kQuiet:
        env.wait_idle();
        env.run(600);
        break;
    }
    uint64_t cut_before = 0;
    for (auto& agent : env.home) cut_before += agent->cut_acks_sent;
    env.note("reset %s", phase_name(phase));
    reset_with_accesses(env, first, round);
    check_first_accesses(env, first, phase_name(phase));
    if (phase == Phase::kHandshake) {
      uint64_t cut = 0;
      for (auto& agent : env.home) cut += agent->cut_acks_sent;
      if (cut - cut_before != static_cast<uint64_t>(kLinks))
        env.error("reset between LRST and LRST_ACK: %llu acknowledgements of the cut handshake were sent, expected %d",
                  static_cast<unsigned long long>(cut - cut_before), kLinks);
    }
    ++round;
  }
  for (auto& agent : env.home) agent->config.latency = 144;
  full_flush(env);
}

// LRST_ACKs of handshakes that a reset cut short, each sent at the end of
// the answer bound: one that reaches the bridge late in its next quiet
// period, one that meets the bridge in reset, and one that crosses a second
// reset. Each is dropped and counted when it arrives out of reset, and the
// link runs only after the acknowledgement of its own LRST.
TOP_TEST(top_reset_stale_acks, 300000) {
  env.start();
  env.ctrl.check_pready = true;
  env.apb.hold_through_reset = true;
  for (auto& agent : env.home) agent->config.lrst_ack_delay = kLrstAnswerBound;

  const auto wait_handshake = [&] {
    env.run_until(
        [&] {
          for (auto& agent : env.home)
            if (!agent->handshake_open()) return false;
          return true;
        },
        kInitCycles + 200, "LRST at every home");
  };
  const char* const names[] = {"one cycle after LRST", "as its LRST_ACK comes due", "twice, in its quiet period too"};
  for (int round = 0; round < 3; ++round) {
    env.assert_reset();
    env.run(3);
    env.release_reset();
    wait_handshake();
    uint64_t cut_before = 0;
    uint64_t counted_before = 0;
    for (auto& agent : env.home) {
      cut_before += agent->cut_acks_sent;
      counted_before += agent->drops_counted;
    }
    if (round == 1) {
      const Cycle due = env.home[0]->lrst_ack_due();
      for (auto& agent : env.home)
        if (agent->lrst_ack_due() != due) env.error("the links sent their LRSTs in different cycles");
      if (due > env.now + 1) env.run(due - 1 - env.now);
    } else {
      env.run(1);
    }
    if (round == 2) {
      env.assert_reset();
      env.run(2);
      env.release_reset();
      env.run(100);
    }
    env.note("reset %s", names[round]);
    FirstAccesses first;
    reset_with_accesses(env, first, round);
    check_first_accesses(env, first, names[round]);

    uint64_t cut = 0;
    uint64_t counted = 0;
    for (auto& agent : env.home) {
      cut += agent->cut_acks_sent;
      counted += agent->drops_counted;
    }
    if (cut - cut_before != static_cast<uint64_t>(kLinks))
      env.error("reset %s: %llu acknowledgements of the cut handshake were sent, expected %d", names[round],
                static_cast<unsigned long long>(cut - cut_before), kLinks);
    // The model counts a drop only when it reaches the bridge out of reset
    if (round == 1 && counted != counted_before)
      env.error("reset %s: %llu drops counted by the home model, none expected", names[round],
                static_cast<unsigned long long>(counted - counted_before));
    if (round != 1 && counted == counted_before)
      env.error("reset %s: the acknowledgement of the cut handshake was not counted as a drop", names[round]);
  }
  full_flush(env);
}

}  // namespace tb
