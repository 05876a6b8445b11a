// Directed tests of the later review cases (T2 to T18) that no other test covers
#include <algorithm>
#include <map>
#include <set>

#include "helpers.h"

namespace tb {

namespace {

constexpr uint64_t kRegion = 0x1200000;

// Lines from base up with the given home link, and slice unless it is -1
std::vector<uint64_t> lines_of(uint64_t base, int count, int link, int slice = -1) {
  std::vector<uint64_t> lines;
  for (uint64_t line = base; static_cast<int>(lines.size()) < count; ++line)
    if (home_link(line) == link && (slice < 0 || line_slice(line) == slice)) lines.push_back(line);
  return lines;
}

void clear_hooks(Env& env) {
  for (auto& agent : env.home) {
    agent->plan_hook = nullptr;
    agent->arrival_hook = nullptr;
    agent->answer_hook = nullptr;
  }
}

uint64_t home_word(Env& env, uint64_t addr, int bytes) {
  uint64_t value = 0;
  for (int index = bytes - 1; index >= 0; --index)
    value = (value << 8) | env.home[static_cast<size_t>(home_link(addr >> 6))]->read_byte(addr + static_cast<uint64_t>(index));
  return value;
}

// Word of a whole-line load at the given byte offset
uint64_t load_word(const TxnPtr& load, int offset, int bytes) {
  uint64_t value = 0;
  for (int index = bytes - 1; index >= 0; --index) {
    const int byte = offset + index;
    value = (value << 8) | load->beats[static_cast<size_t>(byte / kBeatBytes)].data[byte % kBeatBytes];
  }
  return value;
}

bool load_okay(const TxnPtr& load) {
  if (!load->done || load->beats.empty()) return false;
  for (const ReadBeat& beat : load->beats)
    if (beat.resp != kRespOkay) return false;
  return true;
}

}  // namespace

// T2: a system-scope atomic meets the pending fill of a device-scope load
// miss. The home serves the read before the ATOM, so the fill carries the old
// word, and a device-scope load accepted after the atomic's B must return the
// atomic's result.
TOP_TEST(top_t2_sys_atomic_pending_fill, 200000) {
  env.start();
  struct Variant {
    int hold;  // extra cycles before the fill's DATA leaves the home
    int op;
    int bytes;
    int offset;
  };
  const Variant variants[] = {{600, kAtomAdd, 8, 24}, {30, kAtomXchg, 4, 4}, {1500, kAtomCas, 4, 16}};
  int index = 0;
  for (const Variant& variant : variants) {
    const int link = index % kLinks;
    const uint64_t line = lines_of(kRegion + static_cast<uint64_t>(index) * 0x100, 1, link)[0];
    const uint64_t addr = line * kLineBytes + static_cast<uint64_t>(variant.offset);
    Cycle read_arrived = kNever;
    Cycle atom_arrived = kNever;
    Cycle fill_answered = kNever;
    bool held = false;
    for (auto& agent : env.home) {
      agent->plan_hook = [&, line](const LinkMsg& msg, AnswerPlan& plan) {
        if (msg.op != kMsgRd || msg.line_addr != line || held) return;
        plan.extra_delay = variant.hold;
        held = true;
      };
      agent->arrival_hook = [&, line](const LinkMsg& msg) {
        if (msg.line_addr != line) return;
        if (msg.op == kMsgRd && read_arrived == kNever) read_arrived = env.now;
        if (msg.op == kMsgAtom) atom_arrived = env.now;
      };
      agent->answer_hook = [&, line](const LinkMsg& msg) {
        if (msg.line_addr == line && msg.op == kMsgData && fill_answered == kNever && atom_arrived == kNever)
          fill_answered = env.now;
      };
    }

    // Device-scope miss, its read out at home
    TxnPtr miss = env.load(0, line * kLineBytes, 64, 1, kScopeDevice, 10);
    env.run_until([&] { return read_arrived != kNever; }, 2000, "the fill's read at home");

    // The far atomic, worked by hand on the untouched home word
    const uint64_t old_value = home_word(env, addr, variant.bytes);
    const uint64_t operand = variant.op == kAtomCas ? old_value : variant.bytes == 8 ? 0x500000003ull : 3;
    const uint64_t swap = variant.op == kAtomCas ? 0xC0FFEE11u : 0;
    uint64_t result = 0;
    switch (variant.op) {
      case kAtomAdd:
        result = old_value + operand;
        break;
      case kAtomXchg:
        result = operand;
        break;
      default:
        result = swap;
        break;
    }
    if (variant.bytes == 4) result &= 0xFFFFFFFFull;
    TxnPtr atomic = env.atomic(kPorts - 1, addr, variant.op, variant.bytes, operand, swap, 2, kScopeSystem, 0x40 + index);
    env.wait(atomic, 20000);
    expect_okay(env, atomic, "system-scope atomic beside a pending fill");
    if (atomic->atom_old_seen && atomic->atom_old != old_value)
      env.error("T2 variant %d: old value %#" PRIx64 ", the home held %#" PRIx64, index, atomic->atom_old, old_value);

    // Loads accepted after the atomic's B, of the missing context and another
    TxnPtr same = env.load(0, line * kLineBytes, 64, 1, kScopeDevice, 11);
    TxnPtr other = env.load(1 % kPorts, line * kLineBytes, 64, 3, kScopeDevice, 12);
    env.wait(miss, 20000);
    env.wait(same, 20000);
    env.wait(other, 20000);
    expect_okay(env, miss, "load whose fill was pending");
    for (const TxnPtr& load : {same, other}) {
      if (!load_okay(load)) {
        env.error("T2 variant %d: load after the atomic was not answered OKAY", index);
        continue;
      }
      const uint64_t seen = load_word(load, variant.offset, variant.bytes);
      if (seen != result)
        env.error("T2 variant %d: device load of ctx %d after the atomic's B reads %#" PRIx64
                  ", expected the atomic's result %#" PRIx64 " (old word %#" PRIx64 ")",
                  index, load->ctx(), seen, result, old_value);
    }
    if (home_word(env, addr, variant.bytes) != result)
      env.error("T2 variant %d: home word %#" PRIx64 ", expected %#" PRIx64, index, home_word(env, addr, variant.bytes),
                result);
    if (atom_arrived == kNever || atom_arrived < read_arrived)
      env.error("T2 variant %d: the ATOM did not reach home after the fill's read", index);
    env.note("T2 variant %d: RD at %" PRIu64 ", ATOM at %" PRIu64 ", the fill's DATA left %s the ATOM reached home",
             index, read_arrived, atom_arrived, fill_answered == kNever ? "after" : "before");
    clear_hooks(env);
    ++index;
  }
  full_flush(env);
}

// T6: answers that reach the bridge inside the timeout T while the completion
// path is busy with other fills are taken as answers. Each read's DATA leaves
// the home 2 to 9 cycles before T, counted from the load's acceptance, which
// is no later than its entry into the link. In the large build the lines of
// both links share one slice, so two links' fills meet there, and R is held
// back half the time.
TOP_TEST(top_t6_answer_near_timeout, 100000) {
  env.start();
  constexpr Cycle kTimeout = 100;
  constexpr int kPerLink = 160;
  constexpr int kNearOutstanding = 40;
  env.ctrl.set_timeout(static_cast<uint32_t>(kTimeout));
  std::map<uint64_t, TxnPtr> by_line;
  std::map<uint64_t, Cycle> answered;
  std::map<uint64_t, int> margin;
  for (auto& agent : env.home) {
    agent->config.latency = 0;
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      auto found = by_line.find(msg.line_addr);
      if (msg.op != kMsgRd || found == by_line.end()) return;
      const Cycle due = found->second->accepted + kTimeout - static_cast<Cycle>(margin[msg.line_addr]);
      plan.extra_delay = due > env.now ? static_cast<int>(due - env.now) : 0;
    };
    agent->answer_hook = [&](const LinkMsg& msg) {
      if (by_line.count(msg.line_addr)) answered[msg.line_addr] = env.now;
    };
  }
  // Hits on a port of their own keep the slice's data array busy beside the fills
  const int hit_port = kPorts - 1;
  std::vector<uint64_t> hot = lines_of(kRegion + 0x6000, 16, 0, 0);
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < hot.size(); ++index)
    stores.push_back(env.store(hit_port, hot[index] * kLineBytes, pattern(64, static_cast<int>(index)), 2));
  env.wait_all(stores);
  // Few loads outstanding per port, so that a load enters its link soon
  // after its acceptance and the answers planned from acceptance land near T
  for (int port = 0; port < kLinks; ++port) {
    env.gpu[static_cast<size_t>(port)]->config.r_ready_pct = 50;
    env.gpu[static_cast<size_t>(port)]->config.max_outstanding = kNearOutstanding;
  }

  std::vector<std::vector<uint64_t>> lines;
  for (int link = 0; link < kLinks; ++link) lines.push_back(lines_of(kRegion + 0x4000, kPerLink, link, 0));
  std::vector<TxnPtr> loads;
  std::vector<TxnPtr> hits;
  for (int step = 0; step < kPerLink; ++step) {
    if (env.gpu[static_cast<size_t>(hit_port)]->queued() < 2)
      hits.push_back(env.load(hit_port, hot[static_cast<size_t>(step) % hot.size()] * kLineBytes, 64, 2, kScopeDevice,
                              200 + step % 8));
    for (int link = 0; link < kLinks; ++link) {
      const uint64_t line = lines[static_cast<size_t>(link)][static_cast<size_t>(step)];
      margin[line] = 2 + step % 8;
      TxnPtr load = env.load(link % kPorts, line * kLineBytes, 64, 1, kScopeDevice, step % 64);
      by_line[line] = load;
      loads.push_back(load);
    }
    env.run(1);
  }
  env.wait_all(loads, 40000);
  env.wait_all(hits, 40000);

  int inside = 0;
  int near = 0;
  int refused = 0;
  Cycle slowest_fill = 0;
  for (const auto& entry : by_line) {
    const TxnPtr& load = entry.second;
    auto found = answered.find(entry.first);
    if (found == answered.end() || load->accepted == kNever) continue;
    if (!load->beats.empty()) slowest_fill = std::max(slowest_fill, load->beats[0].time - found->second);
    const Cycle age = found->second - load->accepted;
    if (age >= kTimeout) continue;
    ++inside;
    if (age + 16 >= kTimeout) ++near;
    if (!load_okay(load)) {
      if (refused++ < 4)
        env.error("T6: load of line %#" PRIx64 " answered at age %" PRIu64 " of T %" PRIu64
                  ", inside T, was answered as a timeout",
                  entry.first, age, kTimeout);
    }
  }
  env.note("T6: %d of %zu answers reached the bridge inside T, %d of them within 16 cycles of it, %d refused", inside,
           by_line.size(), near, refused);
  env.note("T6: at most %" PRIu64 " cycles from an answer at the link port to its first R beat", slowest_fill);
  if (near < kPerLink / 2) env.error("T6: only %d answers arrived within 16 cycles of T, so the case was not exercised", near);
  clear_hooks(env);
  for (auto& port : env.gpu) {
    port->config.r_ready_pct = 100;
    port->config.max_outstanding = GpuPortConfig().max_outstanding;
  }
  for (auto& agent : env.home) agent->config.latency = 144;
  env.ctrl.set_timeout(static_cast<uint32_t>(kTimeoutReset));
  full_flush(env);
}

// T5: TIMEOUT at its smallest value and a silent home. Every slice feeds
// link 0 at one read per cycle, and each read must be refused within the
// expiry bound of 1.25 T + 16 cycles from its entry into the link's queue.
// Entry is not seen at the ports, so the test bounds it from above: a read
// that went out entered no later than its RD reached the home, and one that
// never went out no later than if the link had taken the reads one per cycle
// in the order they were accepted, the most that its intake rule allows. On
// top it allows the 12 cycles of bridge overhead per miss that the design
// review gives (R12) for the way back to the port.
TOP_TEST(top_t5_mass_expiry_one_link, 100000) {
  env.start();
  constexpr Cycle kOverhead = 12;
  constexpr int kPerSlice = 120;
  env.ctrl.set_timeout(64);
  const Cycle bound = env.model.timeout_max();
  std::map<uint64_t, Cycle> sent;
  for (auto& agent : env.home) {
    agent->config.rd_lost_permille = 1000;
    agent->arrival_hook = [&](const LinkMsg& msg) {
      if (msg.op == kMsgRd) sent[msg.line_addr] = env.now;
    };
  }

  std::vector<std::vector<uint64_t>> lines;
  for (int slice = 0; slice < kSlices; ++slice) lines.push_back(lines_of(kRegion + 0x8000, kPerSlice, 0, slice));
  std::vector<TxnPtr> loads;
  for (int step = 0; step < kPerSlice; ++step) {
    for (int slice = 0; slice < kSlices; ++slice)
      loads.push_back(env.load(slice % kPorts, lines[static_cast<size_t>(slice)][static_cast<size_t>(step)] * kLineBytes,
                               32, 1, kScopeDevice, step % 64));
    env.run(1);
  }
  env.wait_all(loads, 20000);

  std::vector<TxnPtr> by_accept = loads;
  std::sort(by_accept.begin(), by_accept.end(),
            [](const TxnPtr& one, const TxnPtr& other) { return one->accepted < other->accepted; });
  Cycle paced = 0;
  Cycle oldest[2] = {};
  int late[2] = {};
  int count[2] = {};
  for (const TxnPtr& load : by_accept) {
    if (!load->done || load->beats.empty()) continue;
    paced = std::max(paced + 1, load->accepted);
    if (load->beats[0].resp != kRespSlverr)
      env.error("T5: a load of a silent home answered %d, expected SLVERR", load->beats[0].resp);
    auto found = sent.find(load->ax.addr / kLineBytes);
    const int on_wire = found != sent.end() ? 1 : 0;
    const Cycle entry = on_wire ? found->second : paced;
    const Cycle age = load->beats[0].time - entry;
    ++count[on_wire];
    oldest[on_wire] = std::max(oldest[on_wire], age);
    if (age > bound + kOverhead && late[0] + late[1] < 4)
      env.error("T5: a load accepted at %" PRIu64 " (%s at %" PRIu64 ") was refused at %" PRIu64
                ", %" PRIu64 " cycles later, the bound is %" PRIu64 " plus %" PRIu64 " cycles of overhead",
                load->accepted, on_wire ? "RD at home" : "never sent, paced entry", entry, load->beats[0].time, age,
                bound, kOverhead);
    if (age > bound + kOverhead) ++late[on_wire];
  }
  env.note("T5: %d loads sent and lost, the slowest refused %" PRIu64 " cycles after its RD reached home, %d past %" PRIu64,
           count[1], oldest[1], late[1], bound + kOverhead);
  env.note("T5: %d loads never sent, the slowest refused %" PRIu64 " cycles after its paced entry, %d past %" PRIu64,
           count[0], oldest[0], late[0], bound + kOverhead);

  // Every read tracker of the link stays held by the lost reads, so the
  // bridge is reset before the test ends
  env.assert_reset();
  env.run(4);
  for (auto& agent : env.home) agent->config.rd_lost_permille = 0;
  env.release_reset();
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake after reset");
  TxnPtr after = env.load(0, lines[0][0] * kLineBytes, 64, 1);
  env.wait(after);
  expect_okay(env, after, "load after the reset");
}

// T10 with a shared-line failure: device-scope operations of a context that
// is owed the failure complete at once with ok, and so does a system-scope
// acquire. The next system-scope release reports it and clears it.
TOP_TEST(top_t10_device_release_owed_failure, 200000) {
  env.start();
  const uint64_t line = lines_of(kRegion + 0xC000, 1, 0)[0];
  bool failed = false;
  for (auto& agent : env.home)
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgWr && msg.line_addr == line && !failed) {
        plan.kind = AnswerPlan::kErr;
        plan.apply = false;
        failed = true;
      }
    };
  env.wait(env.store(0, line * kLineBytes, pattern(8, 1), 1));
  env.wait(env.store(1 % kPorts, line * kLineBytes + 8, pattern(8, 2), 2));
  SopPtr first = env.release(1);
  expect_status(env, first, kStatusLinkErr, "release of the first writer, which drains the failed write");
  if (!failed) env.error("T10: the shared line was not written back");
  env.run(40);

  // Context 2 is owed the failure now
  const SopPtr device_ops[] = {env.scope_op(kSopRel, 2, false, kScopeDevice),
                               env.scope_op(kSopRelAcq, 2, false, kScopeDevice),
                               env.scope_op(kSopRel, 2, true, kScopeDevice),
                               env.scope_op(kSopAcq, 2, false, kScopeSystem)};
  for (const SopPtr& op : device_ops) {
    expect_status(env, op, kStatusOk, "operation that leaves the failure to the next system-scope release");
    if (op->done && op->op.scope == kScopeDevice && op_latency(op) > kEmptyReleaseLimit)
      env.error("T10: device-scope op %d took %" PRIu64 " cycles, not at once", op->op.op, op_latency(op));
  }
  SopPtr owed = env.release(2);
  expect_status(env, owed, kStatusLinkErr, "next system-scope release of the second writer");
  SopPtr cleared = env.release(2);
  expect_status(env, cleared, kStatusOk, "the release after that");
  full_flush(env);
}

// T11: two releases of one context merged into one pass each carry the
// pass's status and lines, so each reports a shared-line failure owed to the
// context. Context 4 stores nothing. Its two releases queue behind a long pass
// of context 1, which writes back a shared line first (group 0) and is
// answered ERR while the pass still waits for trackers.
TOP_TEST(top_t11_merged_releases_shared_failure, 300000) {
  env.start();
  constexpr int kDelay = 800;
  const uint64_t shared = kRegion + 0x10000;
  std::vector<uint64_t> dirty;
  for (int link = 0; link < kLinks; ++link)
    for (uint64_t line : lines_of(shared + 0x400, 300, link))
      if (((line >> 4) & 63) != 0 && ((line >> 3) & 63) != 0 && static_cast<int>(dirty.size()) < 160 * (link + 1))
        dirty.push_back(line);
  const std::set<uint64_t> slow(dirty.begin(), dirty.end());
  Cycle failed = kNever;
  for (auto& agent : env.home) {
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op != kMsgWr) return;
      if (slow.count(msg.line_addr)) plan.extra_delay = kDelay;
      if (msg.line_addr == shared && failed == kNever) {
        plan.kind = AnswerPlan::kErr;
        plan.apply = false;
      }
    };
    agent->answer_hook = [&](const LinkMsg& msg) {
      if (msg.line_addr == shared && msg.op == kMsgErr && failed == kNever) failed = env.now;
    };
  }
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < dirty.size(); ++index)
    stores.push_back(env.store(static_cast<int>(index) % kPorts, dirty[index] * kLineBytes, pattern(64, static_cast<int>(index)), 1));
  env.wait_all(stores);
  env.wait(env.store(0, shared * kLineBytes, pattern(8, 1), 2));
  env.wait(env.store(1 % kPorts, shared * kLineBytes + 8, pattern(8, 2), 3));

  SopPtr pass = env.release(1);
  SopPtr first = env.release(4);
  SopPtr second = env.release(4);
  expect_status(env, pass, kStatusLinkErr, "release whose pass wrote the shared line back");
  env.wait(first, 50000);
  env.wait(second, 50000);
  if (failed == kNever) {
    env.error("T11: the shared line's writeback was never answered ERR, so the case was not exercised");
  } else if (first->done && second->done) {
    env.note("T11: ERR at %" PRIu64 ", merged releases completed at %" PRIu64 " and %" PRIu64 " with status %d and %d, "
             "lines %d and %d",
             failed, first->completed, second->completed, first->cmpl.status, second->cmpl.status, first->cmpl.lines,
             second->cmpl.lines);
    if (std::min(first->completed, second->completed) <= failed + 16)
      env.error("T11: a merged release completed within 16 cycles of the ERR, so the case was not exercised");
    expect_status(env, first, kStatusLinkErr, "first merged release of ctx 4");
    expect_status(env, second, kStatusLinkErr, "second merged release of ctx 4");
    if (first->cmpl.lines != second->cmpl.lines)
      env.error("T11: merged releases report %d and %d lines, expected the pass's count in both", first->cmpl.lines,
                second->cmpl.lines);
  }
  expect_status(env, env.release(4), kStatusOk, "next release of ctx 4, after the failure was reported");
  expect_status(env, env.release(2), kStatusLinkErr, "first release of a writer of the shared line");
  expect_status(env, env.release(2), kStatusOk, "next release of that writer");
  clear_hooks(env);
  full_flush(env);
}

// T15: doorbells rung during the init walk count in STATUS's command queue
// fields, while the rest of STATUS keeps its reset value until the walk ends
TOP_TEST(top_t15_status_during_init, 100000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  env.assert_reset();
  env.run(3);
  env.release_reset();
  env.run(3);
  ctrl.expect(BTH_STATUS, ~0u, BTH_STATUS_RESET, "STATUS at the start of the init walk");
  std::vector<CmdPtr> commands;
  auto ring = [&](int count) {
    for (int index = 0; index < count; ++index) {
      const int tag = static_cast<int>(commands.size());
      commands.push_back(ctrl.command(tag % 3 == 0 ? kSopAcq : kSopRel, tag % kContexts, false, kScopeDevice, tag));
    }
  };
  ring(5);
  ctrl.expect(BTH_STATUS, ~0u, 59u << 16, "STATUS after 5 doorbells in the init walk");
  ring(59);
  ctrl.expect(BTH_STATUS, ~0u, 1u << 8, "STATUS with the command queue full in the init walk");

  // A doorbell on the full queue is dropped
  auto extra = std::make_shared<CmdTxn>();
  extra->op.op = kSopRel;
  extra->op.ctx = 1;
  extra->op.scope = kScopeDevice;
  extra->op.tag = 0x80;
  extra->dropped = true;
  ctrl.stage(extra);
  ctrl.ring(extra);
  ctrl.expect(BTH_STATUS, ~0u, 1u << 8, "STATUS after a doorbell dropped in the init walk");
  if (env.now >= env.reset_released + kInitCycles)
    env.error("T15: the doorbells took until %" PRIu64 " cycles after reset, past the init walk",
              env.now - env.reset_released);
  ctrl.expect(BTH_ERR_STATUS, 0x4, 0x4, "ERR_STATUS after the dropped doorbell");

  // After the walk every command runs and posts
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake after reset");
  ctrl.drain(20000);
  for (const CmdPtr& cmd : commands)
    if (!cmd->done) env.error("T15: command tag %d rung in the init walk did not complete", cmd->op.tag);
  full_flush(env);
}

// T17: a byte whose write failed or timed out may read back as the home
// holds it once the cache has given the line up (an acquire drops the clean
// copy), and otherwise as the GPU stored it
TOP_TEST(top_t17_load_after_failed_write, 200000) {
  env.start();
  constexpr Cycle kTimeout = 256;
  env.ctrl.set_timeout(static_cast<uint32_t>(kTimeout));
  struct Variant {
    const char* name;
    bool apply;
    int delay;
    int status;
  };
  const Variant variants[] = {{"ERR, not applied", false, 0, kStatusLinkErr},
                              {"ERR past the timeout, not applied", false, 400, kStatusTimeout},
                              {"ERR, applied", true, 0, kStatusLinkErr}};
  int index = 0;
  for (const Variant& variant : variants) {
    const uint64_t line = lines_of(kRegion + 0x14000 + static_cast<uint64_t>(index) * 0x40, 1, index % kLinks)[0];
    Cycle answered = kNever;
    for (auto& agent : env.home) {
      agent->plan_hook = [&, line](const LinkMsg& msg, AnswerPlan& plan) {
        if (msg.op != kMsgWr || msg.line_addr != line || answered != kNever) return;
        plan.kind = AnswerPlan::kErr;
        plan.apply = variant.apply;
        plan.extra_delay = variant.delay;
      };
      agent->answer_hook = [&, line](const LinkMsg& msg) {
        if (msg.line_addr == line && msg.op == kMsgErr) answered = env.now;
      };
    }
    const std::vector<uint8_t> stored = pattern(64, 30 + index);
    env.wait(env.store(0, line * kLineBytes, stored, 1));
    SopPtr release = env.release(1);
    expect_status(env, release, variant.status, variant.name);
    env.run_until([&] { return answered != kNever; }, 2000, "the ERR answer of the write");
    env.wait(env.acquire(1));

    for (int ctx : {1, 2}) {
      TxnPtr load = env.load(ctx % kPorts, line * kLineBytes, 64, ctx);
      env.wait(load);
      if (!load_okay(load)) {
        env.error("T17 %s: load of ctx %d was not answered OKAY", variant.name, ctx);
        continue;
      }
      for (int offset = 0; offset < kLineBytes; ++offset) {
        const uint8_t seen = static_cast<uint8_t>(load_word(load, offset, 1));
        const uint8_t held = env.home[static_cast<size_t>(home_link(line))]->read_byte(line * kLineBytes + offset);
        if (seen != stored[static_cast<size_t>(offset)] && seen != held) {
          env.error("T17 %s: load of ctx %d byte %d reads %02x, expected the stored %02x or the home's %02x",
                    variant.name, ctx, offset, seen, stored[static_cast<size_t>(offset)], held);
          break;
        }
      }
    }
    clear_hooks(env);
    ++index;
  }
  env.ctrl.set_timeout(static_cast<uint32_t>(kTimeoutReset));
  full_flush(env);
}

// T18: a compare-swap's old value sits at the compare value's lanes on R. The
// ATOM carries the compare value at atom_offset and the swap value after it,
// with its mask over both, and the home's DATA holds the old value at
// atom_offset. Each case is worked by hand from the untouched home word.
TOP_TEST(top_t18_compare_swap_lanes, 200000) {
  env.start();
  struct Case {
    int bytes;
    int offset;
    int scope;
    bool match;
  };
  const Case cases[] = {{4, 0, kScopeDevice, true},   {4, 56, kScopeDevice, false}, {8, 16, kScopeDevice, true},
                        {8, 48, kScopeDevice, true},  {4, 24, kScopeSystem, true},  {4, 40, kScopeSystem, false},
                        {8, 0, kScopeSystem, false},  {8, 48, kScopeSystem, true}};
  int index = 0;
  for (const Case& item : cases) {
    const uint64_t line = lines_of(kRegion + 0x18000 + static_cast<uint64_t>(index) * 0x40, 1, index % kLinks)[0];
    const uint64_t addr = line * kLineBytes + static_cast<uint64_t>(item.offset);
    const uint64_t width = item.bytes == 8 ? ~0ull : 0xFFFFFFFFull;
    const uint64_t old_value = home_word(env, addr, item.bytes);
    const uint64_t compare = item.match ? old_value : (old_value ^ 0x100) & width;
    const uint64_t swap = 0xA5C3E1F00F1E3C5Aull & width;
    const uint64_t result = item.match ? swap : old_value;
    bool atom_seen = false;
    for (auto& agent : env.home)
      agent->arrival_hook = [&, line](const LinkMsg& msg) {
        if (msg.op != kMsgAtom || msg.line_addr != line) return;
        atom_seen = true;
        uint64_t carried_compare = 0;
        uint64_t carried_swap = 0;
        for (int byte = item.bytes - 1; byte >= 0; --byte) {
          carried_compare = (carried_compare << 8) | msg.data[item.offset + byte];
          carried_swap = (carried_swap << 8) | msg.data[item.offset + item.bytes + byte];
        }
        const uint64_t mask = (item.bytes == 8 ? 0xFFFFull : 0xFFull) << item.offset;
        if (msg.atom_offset != item.offset || msg.atom_wide != (item.bytes == 8) || msg.atom_op != kAtomCas ||
            msg.mask != mask || carried_compare != compare || carried_swap != swap)
          env.error("T18 case %d: ATOM offset %d wide %d op %d mask %016" PRIx64 " compare %#" PRIx64
                    " swap %#" PRIx64 ", expected offset %d, wide %d, CAS, mask %016" PRIx64 " and %#" PRIx64
                    ", %#" PRIx64,
                    index, msg.atom_offset, msg.atom_wide, msg.atom_op, msg.mask, carried_compare, carried_swap,
                    item.offset, item.bytes == 8, mask, compare, swap);
      };
    TxnPtr atomic = env.atomic(index % kPorts, addr, kAtomCas, item.bytes, compare, swap, 1, item.scope, 0x60 + index);
    env.wait(atomic);
    expect_okay(env, atomic, "compare-swap");
    if (atomic->done && !atomic->beats.empty() && atomic->beats[0].resp == kRespOkay) {
      const int lane = item.offset % kBeatBytes;
      uint64_t seen = 0;
      for (int byte = item.bytes - 1; byte >= 0; --byte) seen = (seen << 8) | atomic->beats[0].data[lane + byte];
      if (seen != old_value)
        env.error("T18 case %d: %d-bit %s compare-swap at offset %d returns %#" PRIx64
                  " at the compare lanes, expected the old value %#" PRIx64,
                  index, item.bytes * 8, item.scope == kScopeSystem ? "system" : "device", item.offset, seen, old_value);
    }
    if (item.scope == kScopeSystem && !atom_seen) env.error("T18 case %d: no ATOM reached the home", index);
    TxnPtr load = env.load((index + 1) % kPorts, line * kLineBytes, 64, 2);
    env.wait(load);
    if (load_okay(load) && load_word(load, item.offset, item.bytes) != result)
      env.error("T18 case %d: the word reads %#" PRIx64 " after the compare-swap, expected %#" PRIx64, index,
                load_word(load, item.offset, item.bytes), result);
    clear_hooks(env);
    ++index;
  }
  full_flush(env);
}

// T19: a context-ALL release that joins a queued one carries the group's
// status, even for a write that failed before the second one was accepted.
// Context 2's write-through fails first. Both ALL releases then queue behind
// a slow pass of context 5, so the second joins the first.
TOP_TEST(top_t19_merged_all_releases_earlier_failure, 300000) {
  env.start();
  constexpr int kDelay = 600;
  const uint64_t failing = lines_of(kRegion + 0x20000, 1, 0)[0];
  const std::vector<uint64_t> slow_lines = lines_of(kRegion + 0x21000, 16, 0);
  const std::set<uint64_t> slow(slow_lines.begin(), slow_lines.end());
  Cycle failed = kNever;
  for (auto& agent : env.home) {
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op != kMsgWr) return;
      if (slow.count(msg.line_addr)) plan.extra_delay = kDelay;
      if (msg.line_addr == failing && failed == kNever) {
        plan.kind = AnswerPlan::kErr;
        plan.apply = false;
      }
    };
    agent->answer_hook = [&](const LinkMsg& msg) {
      if (msg.line_addr == failing && msg.op == kMsgErr && failed == kNever) failed = env.now;
    };
  }

  // The failure, answered well before either ALL release
  env.wait(env.store(0, failing * kLineBytes, pattern(8, 1), 2, kScopeSystem));
  env.run_until([&] { return failed != kNever; }, 2000, "ERR of context 2's write-through");
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < slow_lines.size(); ++index)
    stores.push_back(env.store(static_cast<int>(index) % kPorts, slow_lines[index] * kLineBytes,
                               pattern(64, static_cast<int>(index)), 5));
  env.wait_all(stores);
  env.run(100);

  SopPtr own = env.release(5);
  env.run(20);
  SopPtr first = env.release(0, true);
  SopPtr second = env.release(0, true);
  expect_status(env, own, kStatusOk, "release of context 5, whose writes all succeed");
  expect_status(env, first, kStatusLinkErr, "first ALL release, which drains context 2's failed write");
  expect_status(env, second, kStatusLinkErr, "ALL release that joined the first");
  if (failed == kNever) {
    env.error("T19: the write-through was never answered ERR, so the case was not exercised");
  } else if (own->done && first->done && second->done) {
    env.note("T19: ERR at %" PRIu64 ", ALL releases accepted at %" PRIu64 " and %" PRIu64
             ", context 5 done at %" PRIu64 ", lines %d and %d",
             failed, first->accepted, second->accepted, own->completed, first->cmpl.lines, second->cmpl.lines);
    if (second->accepted >= own->completed || second->accepted <= failed + 16)
      env.error("T19: the second ALL release was not accepted while the first queued, so the case was not exercised");
    if (first->cmpl.lines != second->cmpl.lines)
      env.error("T19: joined ALL releases report %d and %d lines, expected the pass's count in both",
                first->cmpl.lines, second->cmpl.lines);
  }
  expect_status(env, env.release(2), kStatusOk, "next release of context 2, after the ALL releases reported it");
  clear_hooks(env);
  full_flush(env);
}

}  // namespace tb
