// Directed tests of the later review cases (T2 to T18) that no other test covers
#include <map>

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
  for (auto& port : env.gpu) port->config.r_ready_pct = 50;

  std::vector<std::vector<uint64_t>> lines;
  for (int link = 0; link < kLinks; ++link) lines.push_back(lines_of(kRegion + 0x4000, kPerLink, link, 0));
  std::vector<TxnPtr> loads;
  for (int step = 0; step < kPerLink; ++step) {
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
  for (auto& port : env.gpu) port->config.r_ready_pct = 100;
  for (auto& agent : env.home) agent->config.latency = 144;
  env.ctrl.set_timeout(static_cast<uint32_t>(kTimeoutReset));
  full_flush(env);
}

// T5: TIMEOUT at its smallest value and a silent home. Every slice feeds
// link 0 at one read per cycle, and each read must be refused within the
// expiry bound of 1.25 T + 16 cycles from its entry into the link. The test
// sees entry and expiry only through the ports, so it allows the 12 cycles of
// bridge overhead per miss that the design review gives (R12) on top.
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

  Cycle oldest[2] = {};
  int late[2] = {};
  int count[2] = {};
  for (const TxnPtr& load : loads) {
    if (!load->done || load->beats.empty()) continue;
    if (load->beats[0].resp != kRespSlverr)
      env.error("T5: a load of a silent home answered %d, expected SLVERR", load->beats[0].resp);
    auto found = sent.find(load->ax.addr / kLineBytes);
    const int on_wire = found != sent.end() ? 1 : 0;
    const Cycle age = load->beats[0].time - load->accepted;
    ++count[on_wire];
    oldest[on_wire] = std::max(oldest[on_wire], age);
    if (age > bound + kOverhead && late[0] + late[1] < 4)
      env.error("T5: a load accepted at %" PRIu64 " (RD %s) was refused %" PRIu64
                " cycles later, the bound is %" PRIu64 " plus %" PRIu64 " cycles of overhead",
                load->accepted, on_wire ? "sent" : "never sent", age, bound, kOverhead);
    if (age > bound + kOverhead) ++late[on_wire];
  }
  env.note("T5: %d loads sent and lost, the slowest refused %" PRIu64 " cycles after acceptance, %d past %" PRIu64,
           count[1], oldest[1], late[1], bound + kOverhead);
  env.note("T5: %d loads never sent, the slowest refused %" PRIu64 " cycles after acceptance, %d past %" PRIu64,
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

}  // namespace tb
