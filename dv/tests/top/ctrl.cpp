// Control unit at the top level: registers, command and completion queues, errors, interrupt
#include <algorithm>
#include <set>

#include "helpers.h"
#include "traffic.h"

namespace tb {

namespace {

uint32_t status_ready() { return BTH_STATUS_INIT_DONE | (((1u << kLinks) - 1) << 1) | (BTH_CMD_QUEUE_DEPTH << 16); }

uint8_t loaded_byte(const TxnPtr& load, int offset) {
  const size_t beat = static_cast<size_t>(offset / kBeatBytes);
  if (beat >= load->beats.size()) return 0;
  return load->beats[beat].data[offset % kBeatBytes];
}

// Lines that reach a home by WR, and RD arrivals per line, from now on
struct LinkLog {
  std::vector<uint64_t> writes;
  std::map<uint64_t, int> reads;
};

void log_links(Env& env, LinkLog& log) {
  for (auto& agent : env.home)
    agent->arrival_hook = [&log](const LinkMsg& msg) {
      if (msg.op == kMsgWr) log.writes.push_back(msg.line_addr);
      if (msg.op == kMsgRd) ++log.reads[msg.line_addr];
    };
}

void expect_record(Env& env, const CmdPtr& cmd, int tag, int status, int lines, const char* what) {
  if (!cmd->done) {
    env.error("%s: no completion record", what);
    return;
  }
  const uint32_t record = cmd->record;
  if (static_cast<int>(BTH_CMPL_TAG(record)) != tag || static_cast<int>(BTH_CMPL_STATUS(record)) != status ||
      static_cast<int>(BTH_CMPL_LINES(record)) != lines)
    env.error("%s: record %#010x, expected tag %#x, status %d and %d lines", what, record, tag, status, lines);
}

// One command as the driver issues it, waited for
CmdPtr run_command(Env& env, int op, int ctx, bool all, int scope, int tag, int status = -1) {
  CmdPtr cmd = env.ctrl.command(op, ctx, all, scope, tag);
  cmd->expected_status = status;
  env.ctrl.complete(cmd);
  return cmd;
}

CmdPtr run_range(Env& env, uint64_t base, uint32_t lines, int tag, int status = -1) {
  CmdPtr cmd = env.ctrl.command(kSopInvRange, 0, false, kScopeSystem, tag, base, lines);
  cmd->expected_status = status;
  env.ctrl.complete(cmd);
  return cmd;
}

void wait_stores(Env& env, const std::vector<TxnPtr>& stores) {
  env.wait_all(stores);
  for (const TxnPtr& store : stores) expect_okay(env, store, "store");
}

void check_irq_pin(Env& env, bool expected, const char* what) {
  env.run(2);
  if (env.pins.irq != expected) env.error("%s: bth_irq is %d, expected %d", what, env.pins.irq, expected);
}

// The home byte is still the initial one: no write of the line reached it
void expect_not_written(Env& env, uint64_t line, const char* what) {
  const int link = home_link(line);
  for (int offset = 0; offset < kLineBytes; ++offset) {
    const uint64_t addr = line * kLineBytes + offset;
    if (env.home[static_cast<size_t>(link)]->read_byte(addr) != initial_byte(addr)) {
      env.error("%s: line %#" PRIx64 " reached its home", what, line);
      return;
    }
  }
}

void clear_errors(Env& env) {
  env.ctrl.write(BTH_ERR_STATUS, 0x7);
  env.ctrl.write(BTH_IRQ_STATUS, 0xE);
}

}  // namespace

// Reset values, access types and unlisted addresses
TOP_TEST(top_ctrl_register_map, 200000) {
  CtrlModel& ctrl = env.ctrl;
  ctrl.check_pready = true;
  static_assert(BTH_ID_PORTS(BTH_ID_RESET_LARGE) == 4 && BTH_ID_CONTEXTS(BTH_ID_RESET_LARGE) == 16, "ID, large");
  static_assert(BTH_ID_SLICES(BTH_ID_RESET_SMALL) == 1 && BTH_ID_CONTEXTS(BTH_ID_RESET_SMALL) == 8, "ID, small");
  env.assert_reset();
  env.run(4);
  env.release_reset();
  env.run(3);

  // During the init walk
  for (const RegSpec& reg : register_map()) {
    if (reg.type == RegType::kWo) continue;
    ctrl.expect(reg.offset, ~0u, reg.reset, reg.name);
  }

  // Init done after the walk, and each link up only once its handshake is done
  uint32_t seen = 0;
  env.run_until([&] {
    const uint32_t status = ctrl.read(BTH_STATUS);
    if ((status & BTH_STATUS_INIT_DONE) && !(seen & BTH_STATUS_INIT_DONE) &&
        env.now < env.reset_released + static_cast<Cycle>(kInitCycles))
      env.error("STATUS shows init done %" PRIu64 " cycles after reset", env.now - env.reset_released);
    for (int link = 0; link < kLinks; ++link)
      if ((status & BTH_STATUS_LINK_UP(link)) && !env.home[static_cast<size_t>(link)]->up())
        env.error("STATUS shows link %d up before its LRST_ACK", link);
    if ((status & ~BTH_STATUS_INIT_DONE & 0x6u) && !(status & BTH_STATUS_INIT_DONE))
      env.error("STATUS shows a link up before init done");
    seen |= status;
    return status == status_ready();
  }, kInitCycles + 2000, "STATUS with init done and every link up");
  ctrl.expect(BTH_STATUS, ~0u, status_ready(), "STATUS with the links up");

  // Read-write: every field bit, byte strobes, and back to reset
  for (const RegSpec& reg : register_map()) {
    if (reg.type != RegType::kRw) continue;
    const bool timeout = reg.offset == BTH_TIMEOUT;
    auto stored = [&](uint32_t value) {
      value &= reg.fields;
      return timeout && value < BTH_TIMEOUT_MIN ? BTH_TIMEOUT_MIN : value;
    };
    uint32_t held = stored(0xFFFFFFFFu);
    ctrl.write(reg.offset, 0xFFFFFFFFu);
    ctrl.expect(reg.offset, ~0u, held, reg.name);
    ctrl.write(reg.offset, 0);
    held = stored(0);
    ctrl.expect(reg.offset, ~0u, held, reg.name);
    ctrl.write(reg.offset, 0x5AC3A55Au);
    held = stored(0x5AC3A55Au);
    ctrl.expect(reg.offset, ~0u, held, reg.name);
    for (uint32_t strb : {0x1u, 0x2u, 0x4u, 0x8u, 0x5u, 0xAu}) {
      uint32_t lanes = 0;
      for (int lane = 0; lane < 4; ++lane)
        if ((strb >> lane) & 1) lanes |= 0xFFu << (8 * lane);
      const uint32_t data = ~held;
      ctrl.last = env.apb.write(reg.offset, data, strb);
      env.run_until([&] { return ctrl.last->done; }, 100, "an APB write with strobes");
      if (ctrl.last->slverr || ctrl.last->wait_states) env.error("%s: write with PSTRB %#x answered badly", reg.name, strb);
      held = stored((held & ~lanes) | (data & lanes));
      ctrl.expect(reg.offset, ~0u, held, reg.name);
    }
    ctrl.write(reg.offset, reg.reset);
    ctrl.expect(reg.offset, ~0u, reg.reset, reg.name);
  }
  ctrl.write(BTH_TIMEOUT, 10);
  ctrl.expect(BTH_TIMEOUT, ~0u, BTH_TIMEOUT_MIN, "TIMEOUT written below 64");
  ctrl.write(BTH_TIMEOUT, BTH_TIMEOUT_RESET);
  ctrl.last = env.apb.write(BTH_TIMEOUT, 0, 0x2);
  env.run_until([&] { return ctrl.last->done; }, 100, "an APB write with strobes");
  ctrl.expect(BTH_TIMEOUT, ~0u, BTH_TIMEOUT_MIN, "TIMEOUT cleared by one byte lane");
  ctrl.write(BTH_TIMEOUT, BTH_TIMEOUT_RESET);

  // Read-only registers refuse writes and keep their value
  for (const RegSpec& reg : register_map()) {
    if (reg.type != RegType::kRo && reg.type != RegType::kPop) continue;
    const uint32_t before = ctrl.read(reg.offset);
    ctrl.write(reg.offset, 0xFFFFFFFFu, true);
    ctrl.write(reg.offset, 0, true);
    ctrl.expect(reg.offset, ~0u, before, reg.name);
  }

  // Write-one-to-clear registers with nothing set stay clear
  ctrl.write(BTH_ERR_STATUS, 0xFFFFFFFFu);
  ctrl.write(BTH_IRQ_STATUS, 0xFFFFFFFFu);
  ctrl.expect(BTH_ERR_STATUS, ~0u, 0, "ERR_STATUS");
  ctrl.expect(BTH_IRQ_STATUS, ~0u, 0, "IRQ_STATUS");

  // The doorbell is write-only, and a read of it pushes nothing
  if (ctrl.read(BTH_CMD_DOORBELL, true) != 0) env.error("a read of CMD_DOORBELL did not return 0");
  env.run(200);
  ctrl.expect(BTH_STATUS, ~0u, status_ready(), "STATUS after a read of the doorbell");
  ctrl.expect(BTH_CMPL_DATA, ~0u, 0, "CMPL_DATA after a read of the doorbell");

  // PPROT is ignored
  ctrl.last = env.apb.read(BTH_ID);
  ctrl.last->prot = 7;
  env.run_until([&] { return ctrl.last->done; }, 100, "an APB read with PPROT 7");
  if (ctrl.last->slverr || ctrl.last->rdata != register_map()[0].reset) env.error("a read with PPROT 7 was not served");

  // Every unlisted word answers PSLVERR, reads 0 and ignores writes
  int unlisted = 0;
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    if (find_register(offset)) continue;
    ++unlisted;
    if (ctrl.read(offset, true) != 0) env.error("unlisted offset %#x did not read 0", offset);
    ctrl.write(offset, 0xFFFFFFFFu, true);
  }
  env.note("%d unlisted word offsets answered", unlisted);
  for (const RegSpec& reg : register_map())
    if (reg.type == RegType::kRw || reg.type == RegType::kW1c) ctrl.expect(reg.offset, ~0u, reg.reset, reg.name);
  ctrl.expect(BTH_STATUS, ~0u, status_ready(), "STATUS after the unlisted writes");
  if (env.pins.irq) env.error("bth_irq raised with nothing enabled");

  // Registers still work: a command after all of this
  CmdPtr cmd = run_command(env, kSopRel, 1, false, kScopeSystem, 0x21, kStatusOk);
  expect_record(env, cmd, 0x21, kStatusOk, 0, "empty release after the register sweep");
}

// Addresses with the low two bits set are not in the map
TOP_TEST(top_ctrl_unaligned_address, 100000) {
  env.start();
  for (uint32_t offset : {0x001u, 0x002u, 0x003u, 0x012u, 0x0C5u}) {
    if (env.ctrl.read(offset, true) != 0) env.error("unaligned offset %#x did not read 0", offset);
    env.ctrl.write(offset, 0xFFFFFFFFu, true);
  }
  env.ctrl.expect(BTH_IRQ_MASK, ~0u, 0, "IRQ_MASK after unaligned writes");
  env.ctrl.expect(BTH_CMD_OP, ~0u, 0, "CMD_OP after unaligned writes");
}

// bth_cmd(REL, ctx=3, scope=SYS, tag=0x41)
TOP_TEST(top_ctrl_release_ctx3, 200000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  std::vector<uint64_t> mine, theirs;
  for (int index = 0; index < 6; ++index) mine.push_back(line_on_link(index % kLinks, 100 + index, index));
  for (int index = 0; index < 3; ++index) theirs.push_back(line_on_link(index % kLinks, 120 + index, 3));
  const uint64_t shared = line_on_link(kLinks - 1, 130, 5);
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < mine.size(); ++index)
    stores.push_back(ctrl.store(static_cast<int>(index) % kPorts, mine[index] * kLineBytes + 8 * (index % 4),
                                pattern(24, static_cast<int>(index)), 3));
  for (size_t index = 0; index < theirs.size(); ++index)
    stores.push_back(ctrl.store(0, theirs[index] * kLineBytes, pattern(64, 40 + static_cast<int>(index)), 4));
  wait_stores(env, stores);
  stores.clear();
  stores.push_back(ctrl.store(0, shared * kLineBytes, pattern(8, 60), 4));
  wait_stores(env, stores);
  stores.clear();
  stores.push_back(ctrl.store(kPorts - 1, shared * kLineBytes + 32, pattern(8, 61), 3));
  wait_stores(env, stores);

  LinkLog log;
  log_links(env, log);
  CmdPtr release = run_command(env, kSopRel, 3, false, kScopeSystem, 0x41, kStatusOk);
  expect_record(env, release, 0x41, kStatusOk, static_cast<int>(mine.size()) + 1, "REL of ctx 3");
  std::set<uint64_t> expected(mine.begin(), mine.end());
  expected.insert(shared);
  const std::set<uint64_t> written(log.writes.begin(), log.writes.end());
  if (written != expected || log.writes.size() != expected.size())
    env.error("REL of ctx 3 wrote %zu lines (%zu distinct), expected exactly ctx 3's %zu and the shared line",
              log.writes.size(), written.size(), mine.size());
  if (kLinks > 1) {
    int per_link[2] = {};
    for (uint64_t line : log.writes) ++per_link[home_link(line)];
    if (!per_link[0] || !per_link[1]) env.error("REL of ctx 3 did not write to both sockets");
  }
  for (uint64_t line : theirs) expect_not_written(env, line, "REL of ctx 3, a line of ctx 4");

  // The cache still serves the released bytes, and nothing of ctx 3 is left
  std::vector<TxnPtr> loads;
  for (uint64_t line : mine) loads.push_back(env.load(0, line * kLineBytes, 64, 3));
  env.wait_all(loads);
  CmdPtr again = run_command(env, kSopRel, 3, false, kScopeSystem, 0x45, kStatusOk);
  expect_record(env, again, 0x45, kStatusOk, 0, "second REL of ctx 3");
  CmdPtr other = run_command(env, kSopRel, 4, false, kScopeSystem, 0x46, kStatusOk);
  expect_record(env, other, 0x46, kStatusOk, static_cast<int>(theirs.size()), "REL of ctx 4");
  full_flush(env);
}

// bth_cmd(ACQ, ctx=5, scope=SYS, tag=0x42): every clean line goes stale
TOP_TEST(top_ctrl_acquire_ctx5, 200000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  std::vector<uint64_t> lines;
  for (int index = 0; index < 4; ++index) lines.push_back(line_on_link(index % kLinks, 140 + index, 2 * index));
  std::vector<TxnPtr> loads;
  for (uint64_t line : lines) loads.push_back(env.load(0, line * kLineBytes, 64, 5));
  env.wait_all(loads);
  std::vector<TxnPtr> stores{ctrl.store(1 % kPorts, lines[0] * kLineBytes, pattern(16, 7), 5)};
  wait_stores(env, stores);

  // The CPU writes before the acquire and after it, beside the GPU's bytes
  for (size_t index = 0; index < lines.size(); ++index)
    env.cpu.write(lines[index] * kLineBytes + 32, pattern(16, 80 + static_cast<int>(index)));
  CmdPtr acquire = run_command(env, kSopAcq, 5, false, kScopeSystem, 0x42, kStatusOk);
  expect_record(env, acquire, 0x42, kStatusOk, 0, "ACQ of ctx 5");
  for (size_t index = 0; index < lines.size(); ++index)
    env.cpu.write(lines[index] * kLineBytes + 48, pattern(16, 90 + static_cast<int>(index)));

  LinkLog log;
  log_links(env, log);
  loads.clear();
  for (size_t index = 0; index < lines.size(); ++index)
    loads.push_back(env.load(static_cast<int>(index) % kPorts, lines[index] * kLineBytes, 64, 5));
  env.wait_all(loads);
  for (size_t index = 0; index < lines.size(); ++index) {
    if (!log.reads.count(lines[index])) env.error("a load of line %#" PRIx64 " after the ACQ did not fetch", lines[index]);
    const std::vector<uint8_t> before = pattern(16, 80 + static_cast<int>(index));
    const std::vector<uint8_t> after = pattern(16, 90 + static_cast<int>(index));
    for (int offset = 0; offset < 16; ++offset) {
      if (loaded_byte(loads[index], 32 + offset) != before[static_cast<size_t>(offset)] ||
          loaded_byte(loads[index], 48 + offset) != after[static_cast<size_t>(offset)]) {
        env.error("line %#" PRIx64 ": a load after the ACQ missed the CPU's bytes", lines[index]);
        break;
      }
    }
  }
  const std::vector<uint8_t> dirty = pattern(16, 7);
  for (int offset = 0; offset < 16; ++offset)
    if (loaded_byte(loads[0], offset) != dirty[static_cast<size_t>(offset)]) {
      env.error("the ACQ lost a dirty byte of line %#" PRIx64, lines[0]);
      break;
    }
  full_flush(env);
}

// bth_cmd(REL_ACQ, ctx=ALL, scope=SYS)
TOP_TEST(top_ctrl_release_acquire_all, 200000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  std::vector<TxnPtr> stores;
  std::vector<uint64_t> dirty;
  const int contexts[] = {0, 1, 2, kContexts - 1};
  for (int index = 0; index < 8; ++index) {
    const uint64_t line = line_on_link(index % kLinks, 150 + index, index);
    dirty.push_back(line);
    stores.push_back(ctrl.store(index % kPorts, line * kLineBytes + 4, pattern(20, index), contexts[index % 4]));
  }
  wait_stores(env, stores);
  std::vector<uint64_t> clean;
  std::vector<TxnPtr> loads;
  for (int index = 0; index < 3; ++index) {
    clean.push_back(line_on_link(index % kLinks, 170 + index, 1));
    loads.push_back(env.load(0, clean.back() * kLineBytes, 64, 6));
  }
  env.wait_all(loads);
  for (uint64_t line : clean) env.cpu.write(line * kLineBytes, pattern(32, 3));

  CmdPtr both = run_command(env, kSopRelAcq, 0, true, kScopeSystem, 0x43, kStatusOk);
  expect_record(env, both, 0x43, kStatusOk, static_cast<int>(dirty.size()), "REL_ACQ of all contexts");
  LinkLog log;
  log_links(env, log);
  for (uint64_t line : clean) env.cpu.write(line * kLineBytes + 32, pattern(32, 4));
  loads.clear();
  for (uint64_t line : clean) loads.push_back(env.load(1 % kPorts, line * kLineBytes, 64, 6));
  env.wait_all(loads);
  for (size_t index = 0; index < clean.size(); ++index) {
    if (!log.reads.count(clean[index])) env.error("a load after the REL_ACQ did not fetch");
    if (loaded_byte(loads[index], 40) != pattern(32, 4)[8]) env.error("a load after the REL_ACQ missed a CPU byte");
  }

  // A context number at or above the build's count means every context
  if (kContexts < 16) {
    stores.clear();
    for (int index = 0; index < 3; ++index)
      stores.push_back(ctrl.store(0, dirty[static_cast<size_t>(index)] * kLineBytes, pattern(8, 30 + index), index + 3));
    wait_stores(env, stores);
    CmdPtr wide = run_command(env, kSopRelAcq, kContexts, false, kScopeSystem, 0x44, kStatusOk);
    expect_record(env, wide, 0x44, kStatusOk, 3, "REL_ACQ of a context beyond the build");
  }
  full_flush(env);
}

// bth_cmd(INV_RANGE, base=0x80_4000_0000, len=2M) with dirty, clean, pending
// and evicted lines in and around the range
TOP_TEST(top_ctrl_inv_range, 400000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  const uint64_t base = 0x8040000000ull;
  const uint32_t count = (2u << 20) / kLineBytes;
  const uint64_t first = base / kLineBytes;
  const uint64_t after = first + count;

  // The fills of two lines are held, and the first writeback of one evicted line
  const uint64_t pending = first + 3000;
  const uint64_t pending_dirty = first + 3001;
  const uint64_t evicted = first + 7;
  Cycle victim_write = kNever;
  int held_reads = 0;
  for (auto& agent : env.home)
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgRd && (msg.line_addr == pending || msg.line_addr == pending_dirty)) {
        plan.extra_delay = 1500;
        ++held_reads;
      }
      if (msg.op == kMsgWr && msg.line_addr == evicted && victim_write == kNever) {
        plan.extra_delay = 2000;
        victim_write = env.now;
      }
    };

  // Dirty lines inside and just outside
  const std::vector<uint64_t> inside = {first, first + 5, first + 1000, first + count - 1};
  const std::vector<uint64_t> outside = {first - 1, after, after + 1};
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < inside.size(); ++index)
    stores.push_back(ctrl.store(static_cast<int>(index) % kPorts, inside[index] * kLineBytes + 16, pattern(32, static_cast<int>(index)), 1 + static_cast<int>(index % 2)));
  for (size_t index = 0; index < outside.size(); ++index)
    stores.push_back(ctrl.store(0, outside[index] * kLineBytes, pattern(64, 10 + static_cast<int>(index)), 2));
  wait_stores(env, stores);

  // Clean lines inside
  const std::vector<uint64_t> clean = {first + 200, first + 20000};
  std::vector<TxnPtr> loads;
  for (uint64_t line : clean) loads.push_back(env.load(0, line * kLineBytes, 64, 3));
  env.wait_all(loads);

  // A line evicted with its writeback unanswered
  stores.clear();
  stores.push_back(ctrl.store(0, evicted * kLineBytes, pattern(64, 20), 2));
  wait_stores(env, stores);
  stores.clear();
  for (int way = 1; way <= 16; ++way)
    stores.push_back(ctrl.store(way % kPorts, (evicted + (static_cast<uint64_t>(way) << 15)) * kLineBytes, pattern(64, 20 + way), 2));
  wait_stores(env, stores);
  env.run_until([&] { return victim_write != kNever; }, 2000, "the writeback of the evicted line");
  if (ctrl.is_dirty(evicted)) env.error("the model did not see the eviction");

  // Two lines with fills outstanding, one of them with dirty bytes
  TxnPtr pending_load = env.load(0, pending * kLineBytes, 64, 3);
  TxnPtr pending_dirty_load = env.load(1 % kPorts, pending_dirty * kLineBytes, 64, 3);
  env.run_until([&] { return held_reads >= 2; }, 2000, "the held fills");
  stores.clear();
  stores.push_back(ctrl.store(0, pending_dirty * kLineBytes + 56, pattern(8, 40), 1));
  wait_stores(env, stores);

  LinkLog log;
  log_links(env, log);
  CmdPtr range = run_range(env, base, count, 0x44, kStatusOk);
  expect_record(env, range, 0x44, kStatusOk, static_cast<int>(inside.size()) + 1, "INV_RANGE");
  if (victim_write != kNever && range->sop.completed <= victim_write + 144 + 2000)
    env.error("INV_RANGE completed before the writeback of its evicted line was acknowledged");
  for (uint64_t line : log.writes)
    if (line < first || line >= after) env.error("INV_RANGE wrote line %#" PRIx64 ", outside its range", line);
  env.wait(pending_load);
  env.wait(pending_dirty_load);
  expect_okay(env, pending_load, "load of the pending line");

  // Every line of the range was dropped: the CPU's new bytes are seen
  std::vector<uint64_t> dropped = clean;
  dropped.insert(dropped.end(), inside.begin(), inside.end());
  dropped.push_back(pending);
  dropped.push_back(pending_dirty);
  for (uint64_t line : dropped) env.cpu.write(line * kLineBytes + 4, pattern(8, 50));
  loads.clear();
  for (uint64_t line : dropped) loads.push_back(env.load(0, line * kLineBytes, 64, 3));
  env.wait_all(loads);
  for (size_t index = 0; index < dropped.size(); ++index)
    if (loaded_byte(loads[index], 4) != pattern(8, 50)[0] || loaded_byte(loads[index], 11) != pattern(8, 50)[7])
      env.error("line %#" PRIx64 " of the range was still cached after INV_RANGE", dropped[index]);

  // The lines outside stay dirty for their releases
  for (uint64_t line : outside)
    if (!ctrl.is_dirty(line)) env.error("the model lost a dirty line outside the range");
  const int left = ctrl.dirty_count();
  CmdPtr release = run_command(env, kSopRel, 0, true, kScopeSystem, 0x47, kStatusOk);
  expect_record(env, release, 0x47, kStatusOk, left, "release of every context after INV_RANGE");
  full_flush(env);
}

// bth_fence(ctx=3, op=REL, scope=SYS), and at device scope
TOP_TEST(top_ctrl_fence, 200000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  std::vector<TxnPtr> stores;
  for (int index = 0; index < 4; ++index)
    stores.push_back(ctrl.store(index % kPorts, line_on_link(index % kLinks, 180 + index, 7) * kLineBytes, pattern(40, index), 3));
  stores.push_back(ctrl.store(0, line_on_link(0, 190, 2) * kLineBytes, pattern(40, 9), 2));
  wait_stores(env, stores);

  LinkLog log;
  log_links(env, log);
  SopPtr device = env.scope_op(kSopRel, 3, false, kScopeDevice);
  env.wait(device);
  if (device->done && op_latency(device) > static_cast<Cycle>(kEmptyReleaseLimit))
    env.error("a device-scope fence took %" PRIu64 " cycles", op_latency(device));
  SopPtr device_all = env.scope_op(kSopRel, 0, true, kScopeDevice);
  env.wait(device_all);
  if (!log.writes.empty()) env.error("a device-scope fence wrote %zu lines", log.writes.size());

  const int expected = ctrl.release_lines(ctrl.context_bits(3, false));
  SopPtr fence = env.scope_op(kSopRel, 3, false, kScopeSystem);
  expect_status(env, fence, kStatusOk, "system-scope fence of ctx 3");
  if (fence->done && fence->cmpl.lines != expected)
    env.error("system-scope fence of ctx 3: lines %d, the model counts %d", fence->cmpl.lines, expected);
  if (static_cast<int>(log.writes.size()) != expected)
    env.error("system-scope fence of ctx 3: %zu writes reached the homes, expected %d", log.writes.size(), expected);

  // Completions of the port never enter the completion queue
  ctrl.expect(BTH_STATUS, ~0u, status_ready(), "STATUS after fences");
  ctrl.expect(BTH_CMPL_DATA, ~0u, 0, "CMPL_DATA after fences");
  full_flush(env);
}

// Every completion status through the command queue, with error capture
TOP_TEST(top_ctrl_status_codes, 200000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  ctrl.set_timeout(256);
  const uint64_t late = line_on_link(0, 200, 1);
  const uint64_t poisoned = line_on_link(kLinks - 1, 201, 2);
  const uint64_t refused = line_on_link(0, 202, 3);
  for (auto& agent : env.home)
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op != kMsgWr) return;
      if (msg.line_addr == late) plan.extra_delay = 1500;
      if (msg.line_addr == poisoned) plan.kind = AnswerPlan::kPoison;
      if (msg.line_addr == refused) {
        plan.kind = AnswerPlan::kErr;
        plan.apply = false;
      }
    };
  struct Case {
    int ctx;
    uint64_t line;
    int status;
    int type;
    int tag;
  };
  const Case cases[] = {{1, line_on_link(0, 203, 0), kStatusOk, 0, 0x60},
                        {2, late, kStatusTimeout, BTH_ERR_TYPE_TIMEOUT, 0x61},
                        {3, poisoned, kStatusPoison, BTH_ERR_TYPE_POISON, 0x62},
                        {4, refused, kStatusLinkErr, BTH_ERR_TYPE_LINK_ERR, 0x63}};
  for (const Case& item : cases) {
    std::vector<TxnPtr> stores;
    stores.push_back(ctrl.store(0, item.line * kLineBytes, pattern(64, item.ctx), item.ctx));
    stores.push_back(ctrl.store(1 % kPorts, line_on_link(kLinks - 1, 210 + item.ctx, 4) * kLineBytes, pattern(16, item.ctx), item.ctx));
    wait_stores(env, stores);
    CmdPtr release = run_command(env, kSopRel, item.ctx, false, kScopeSystem, item.tag, item.status);
    expect_record(env, release, item.tag, item.status, 2, "release");
    if (item.status == kStatusOk) {
      ctrl.expect(BTH_ERR_STATUS, ~0u, 0, "ERR_STATUS after a clean release");
    } else {
      ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED, "ERR_STATUS after one failed write");
      expect_error_info(env, item.type, home_link(item.line), item.ctx, item.status, item.line, "captured error");
      // The late answer of a timed-out write must come back before the next case
      if (item.status == kStatusTimeout) env.run(2000);
      clear_errors(env);
    }
    CmdPtr next = run_command(env, kSopRel, item.ctx, false, kScopeSystem, item.tag + 8, kStatusOk);
    expect_record(env, next, item.tag + 8, kStatusOk, 0, "next release of the context");
  }
  ctrl.expect(BTH_POISON_COUNT, ~0u, 1, "POISON_COUNT");
  ctrl.expect(BTH_POISON_ADDR_LO, ~0u, static_cast<uint32_t>(poisoned * kLineBytes), "POISON_ADDR_LO");
  ctrl.expect(BTH_POISON_ADDR_HI, ~0u, static_cast<uint32_t>((poisoned * kLineBytes) >> 32), "POISON_ADDR_HI");
  env.run(2000);
  full_flush(env);
}

// Completion queue full, then command queue full
TOP_TEST(top_ctrl_queues_full, 400000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  const uint32_t depth = BTH_CMD_QUEUE_DEPTH;
  ctrl.write(BTH_IRQ_MASK, BTH_IRQ_CMPL);
  auto ring_release = [&](int tag) {
    auto cmd = std::make_shared<CmdTxn>();
    cmd->op.op = kSopRel;
    cmd->op.ctx = 3;
    cmd->op.scope = kScopeSystem;
    cmd->op.tag = tag;
    cmd->expected_status = kStatusOk;
    ctrl.write(BTH_CMD_OP, BTH_CMD_OP_WORD(kSopRel, 0, 3, kScopeSystem, tag));
    return cmd;
  };
  auto wait_records = [&](uint32_t count) {
    env.run_until([&] { return BTH_STATUS_CMPL_COUNT(ctrl.read(BTH_STATUS)) >= count; }, 20000,
                  "the completion records");
  };
  auto pop_in_order = [&](const std::vector<CmdPtr>& cmds) {
    ctrl.popped_tags.clear();
    ctrl.drain(50000);
    std::vector<uint32_t> expected;
    for (const CmdPtr& cmd : cmds)
      if (!cmd->dropped) expected.push_back(static_cast<uint32_t>(cmd->op.tag));
    if (ctrl.popped_tags != expected)
      env.error("%zu records popped, expected %zu in doorbell order", ctrl.popped_tags.size(), expected.size());
    ctrl.expect(BTH_CMPL_DATA, ~0u, 0, "CMPL_DATA once drained");
    ctrl.expect(BTH_STATUS, ~0u, status_ready(), "STATUS once drained");
    ctrl.expect(BTH_IRQ_STATUS, BTH_IRQ_CMPL, 0, "IRQ_STATUS bit 0 once drained");
  };

  // 64 records fill the completion queue, and 40 more commands wait to post
  std::vector<CmdPtr> cmds;
  for (uint32_t tag = 0; tag < depth; ++tag) {
    cmds.push_back(ring_release(static_cast<int>(tag)));
    ctrl.ring(cmds.back());
  }
  wait_records(depth);
  ctrl.expect(BTH_IRQ_STATUS, BTH_IRQ_CMPL, BTH_IRQ_CMPL, "IRQ_STATUS with records queued");
  check_irq_pin(env, true, "completion queue not empty, enabled");
  for (uint32_t tag = depth; tag < depth + 40; ++tag) {
    cmds.push_back(ring_release(static_cast<int>(tag)));
    ctrl.ring(cmds.back());
  }
  env.run(2000);
  const uint32_t status = ctrl.read(BTH_STATUS);
  if (BTH_STATUS_CMPL_COUNT(status) != depth) env.error("STATUS counts %u records, expected %u", BTH_STATUS_CMPL_COUNT(status), depth);
  if (BTH_STATUS_CMD_FREE(status) < depth - 40 || (status & BTH_STATUS_CMD_FULL))
    env.error("STATUS %#010x with 40 commands waiting to post", status);
  pop_in_order(cmds);
  check_irq_pin(env, false, "completion queue drained");

  // With the completion queue full, the command queue fills: the doorbell is
  // refused only once STATUS reports it full, and then always
  cmds.clear();
  ctrl.write(BTH_IRQ_MASK, BTH_IRQ_CMD_DROPPED);
  for (uint32_t tag = 0; tag < depth; ++tag) {
    cmds.push_back(ring_release(static_cast<int>(tag)));
    ctrl.ring(cmds.back());
  }
  wait_records(depth);
  uint32_t accepted = 0;
  int tag = static_cast<int>(depth);
  for (;;) {
    const uint32_t before = ctrl.read(BTH_STATUS);
    if (before & BTH_STATUS_CMD_FULL) {
      if (BTH_STATUS_CMD_FREE(before) != 0) env.error("STATUS %#010x reports full with free entries", before);
      break;
    }
    if (accepted > 3 * depth) {
      env.error("the command queue never filled");
      break;
    }
    cmds.push_back(ring_release(tag++));
    ctrl.ring(cmds.back());
    ++accepted;
  }
  env.note("%u doorbells were taken behind a full completion queue", accepted);
  if (accepted < depth) env.error("the command queue reported full after %u commands, it holds %u", accepted, depth);
  ctrl.expect(BTH_ERR_STATUS, ~0u, 0, "ERR_STATUS before the refused doorbell");
  check_irq_pin(env, false, "before the refused doorbell");
  for (int extra = 0; extra < 2; ++extra) {
    cmds.push_back(ring_release(tag++));
    cmds.back()->dropped = true;
    if (ctrl.ring(cmds.back())) env.error("a doorbell into a full command queue was taken");
  }
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CMD_DROPPED, "ERR_STATUS after a refused doorbell");
  ctrl.expect(BTH_IRQ_STATUS, ~0u, BTH_IRQ_CMPL | BTH_IRQ_CMD_DROPPED, "IRQ_STATUS after a refused doorbell");
  check_irq_pin(env, true, "command dropped, enabled");
  ctrl.write(BTH_IRQ_STATUS, BTH_IRQ_CMD_DROPPED);
  ctrl.expect(BTH_IRQ_STATUS, ~0u, BTH_IRQ_CMPL, "IRQ_STATUS after clearing bit 3");
  check_irq_pin(env, false, "command dropped, cleared");
  ctrl.write(BTH_ERR_STATUS, BTH_ERR_CMD_DROPPED);
  ctrl.expect(BTH_ERR_STATUS, ~0u, 0, "ERR_STATUS after clearing bit 2");
  pop_in_order(cmds);

  // Behind a full completion queue a command waits in the command queue
  // without running, while a shader fence of the same context completes
  cmds.clear();
  for (uint32_t tag = 0; tag < depth; ++tag) {
    cmds.push_back(ring_release(static_cast<int>(tag)));
    ctrl.ring(cmds.back());
  }
  wait_records(depth);
  std::vector<TxnPtr> stores;
  for (int index = 0; index < 6; ++index)
    stores.push_back(ctrl.store(index % kPorts, line_on_link(index % kLinks, 280 + index, 1) * kLineBytes, pattern(64, index), 4));
  wait_stores(env, stores);
  const int writes = ctrl.writes_seen;
  auto late = std::make_shared<CmdTxn>();
  late->op.op = kSopRel;
  late->op.ctx = 4;
  late->op.scope = kScopeSystem;
  late->op.tag = 0xF0;
  late->expected_status = kStatusOk;
  ctrl.write(BTH_CMD_OP, BTH_CMD_OP_WORD(kSopRel, 0, 4, kScopeSystem, 0xF0));
  ctrl.ring(late);
  // The command is accepted only when it leaves the command queue, after the
  // fence below has written the lines, so the model's count at the doorbell
  // does not apply
  late->expected_lines = -1;
  cmds.push_back(late);
  env.run(2000);
  if (ctrl.writes_seen != writes) env.error("a command ran with no completion entry free (%d writes)", ctrl.writes_seen - writes);
  const uint32_t waiting = ctrl.read(BTH_STATUS);
  if (BTH_STATUS_CMD_FREE(waiting) != depth - 1) env.error("STATUS %#010x, expected one command waiting", waiting);
  SopPtr fence = env.release(4);
  env.run_until([&] { return fence->done; }, 5000, "a shader fence behind a full completion queue");
  if (ctrl.writes_seen < writes + 6) env.error("the shader fence completed with %d of its 6 writes seen", ctrl.writes_seen - writes);
  if (BTH_STATUS_CMPL_COUNT(ctrl.read(BTH_STATUS)) != depth) env.error("the completion queue did not stay full");
  pop_in_order(cmds);
  expect_record(env, late, 0xF0, kStatusOk, 0, "REL of ctx 4 that waited behind a full completion queue");
  full_flush(env);
}

// First error with more errors behind it, poison count and first poisoned line, interrupt
TOP_TEST(top_ctrl_errors, 200000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  const uint64_t first = line_on_link(0, 220, 1);
  const uint64_t second = line_on_link(kLinks - 1, 221, 2);
  const uint64_t poison_read = line_on_link(kLinks - 1, 222, 3);
  const uint64_t poison_write = line_on_link(0, 223, 4);
  for (auto& agent : env.home)
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgWr && (msg.line_addr == first || msg.line_addr == second)) plan.kind = AnswerPlan::kErr;
      if (msg.op == kMsgRd && msg.line_addr == poison_read) plan.kind = AnswerPlan::kPoison;
      if (msg.op == kMsgWr && msg.line_addr == poison_write) plan.kind = AnswerPlan::kPoison;
    };

  std::vector<TxnPtr> stores{ctrl.store(0, first * kLineBytes, pattern(64, 1), 5)};
  wait_stores(env, stores);
  expect_status(env, env.release(5), kStatusLinkErr, "release of ctx 5");
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED, "ERR_STATUS after the first error");
  expect_error_info(env, BTH_ERR_TYPE_LINK_ERR, home_link(first), 5, kStatusLinkErr, first, "first error");
  ctrl.expect(BTH_IRQ_STATUS, ~0u, BTH_IRQ_ERROR, "IRQ_STATUS after the first error");
  check_irq_pin(env, false, "error, masked");
  ctrl.write(BTH_IRQ_MASK, BTH_IRQ_ERROR);
  check_irq_pin(env, true, "error, enabled");
  ctrl.write(BTH_IRQ_STATUS, 0);
  check_irq_pin(env, true, "error, zero written");
  ctrl.write(BTH_IRQ_STATUS, BTH_IRQ_ERROR);
  ctrl.expect(BTH_IRQ_STATUS, ~0u, 0, "IRQ_STATUS after clearing bit 1");
  check_irq_pin(env, false, "error, cleared");

  stores = {ctrl.store(0, second * kLineBytes, pattern(64, 2), 6)};
  wait_stores(env, stores);
  expect_status(env, env.release(6), kStatusLinkErr, "release of ctx 6");
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED | BTH_ERR_MORE, "ERR_STATUS after a second error");
  expect_error_info(env, BTH_ERR_TYPE_LINK_ERR, home_link(first), 5, kStatusLinkErr, first, "first error kept");
  check_irq_pin(env, true, "second error, enabled");
  ctrl.last = env.apb.write(BTH_ERR_STATUS, 0xFFFFFFFFu, 0xE);
  env.run_until([&] { return ctrl.last->done; }, 100, "a W1C write without lane 0");
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED | BTH_ERR_MORE, "ERR_STATUS written without its byte lane");
  ctrl.write(BTH_ERR_STATUS, BTH_ERR_MORE);
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED, "ERR_STATUS after clearing bit 1");
  ctrl.write(BTH_ERR_STATUS, BTH_ERR_CAPTURED);
  ctrl.expect(BTH_ERR_STATUS, ~0u, 0, "ERR_STATUS after clearing bit 0");
  expect_error_info(env, BTH_ERR_TYPE_LINK_ERR, home_link(first), 5, kStatusLinkErr, first, "held until the next capture");
  ctrl.write(BTH_IRQ_STATUS, BTH_IRQ_ERROR);

  // A poisoned fill, then a poisoned write answer
  ctrl.write(BTH_IRQ_MASK, BTH_IRQ_POISON);
  TxnPtr load = env.load(0, poison_read * kLineBytes, 64, 2);
  env.wait(load);
  if (load->beats.empty() || load->beats[0].resp != kRespSlverr) env.error("a poisoned fill was not answered SLVERR");
  ctrl.expect(BTH_POISON_COUNT, ~0u, 1, "POISON_COUNT after a poisoned fill");
  ctrl.expect(BTH_POISON_ADDR_LO, ~0u, static_cast<uint32_t>(poison_read * kLineBytes), "POISON_ADDR_LO");
  ctrl.expect(BTH_POISON_ADDR_HI, ~0u, static_cast<uint32_t>((poison_read * kLineBytes) >> 32), "POISON_ADDR_HI");
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED, "ERR_STATUS after a poisoned fill");
  expect_error_info(env, BTH_ERR_TYPE_POISON, home_link(poison_read), 2, kStatusPoison, poison_read, "poisoned fill");
  ctrl.expect(BTH_IRQ_STATUS, ~0u, BTH_IRQ_ERROR | BTH_IRQ_POISON, "IRQ_STATUS after a poisoned fill");
  check_irq_pin(env, true, "poison, enabled");
  ctrl.write(BTH_IRQ_STATUS, BTH_IRQ_POISON | BTH_IRQ_ERROR);
  check_irq_pin(env, false, "poison, cleared");

  stores = {ctrl.store(0, poison_write * kLineBytes, pattern(64, 4), 7 % kContexts)};
  wait_stores(env, stores);
  expect_status(env, env.release(7 % kContexts), kStatusPoison, "release with a poisoned write");
  ctrl.expect(BTH_POISON_COUNT, ~0u, 2, "POISON_COUNT after a poisoned write");
  ctrl.expect(BTH_POISON_ADDR_LO, ~0u, static_cast<uint32_t>(poison_read * kLineBytes), "POISON_ADDR_LO keeps the first");
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED | BTH_ERR_MORE, "ERR_STATUS after the poisoned write");
  ctrl.expect(BTH_IRQ_STATUS, ~0u, BTH_IRQ_ERROR | BTH_IRQ_POISON, "IRQ_STATUS after the poisoned write");
  check_irq_pin(env, true, "second poison, enabled");

  // A completion for a free tracker is captured as type 4
  clear_errors(env);
  env.home[static_cast<size_t>(kLinks - 1)]->send_spurious(kMsgAck, 0x80 | 0x55);
  env.run(200);
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED, "ERR_STATUS after a completion for a free tracker");
  ctrl.expect(BTH_ERR_INFO, 0x1F, static_cast<uint32_t>(BTH_ERR_TYPE_FREE_TAG) | (static_cast<uint32_t>(kLinks - 1) << 4),
              "ERR_INFO type and link of a completion for a free tracker");
  full_flush(env);
}

// Poisoned answers on both links in one cycle: link 0's is captured
TOP_TEST(top_ctrl_error_same_cycle, 100000) {
  env.start();
  if (kLinks < 2) {
    env.error("this test needs the large build's two links");
    return;
  }
  CtrlModel& ctrl = env.ctrl;
  const uint64_t lines[2] = {line_on_link(0, 250, 1), line_on_link(1, 250, 1)};
  const Cycle target = env.now + 2000;
  Cycle answered[2] = {kNever, kNever};
  for (int link = 0; link < 2; ++link)
    env.home[static_cast<size_t>(link)]->plan_hook = [&, link](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op != kMsgWr || msg.line_addr != lines[link]) return;
      plan.kind = AnswerPlan::kPoison;
      plan.extra_delay = static_cast<int>(target - env.now) - env.home[static_cast<size_t>(link)]->config.latency;
      answered[link] = target;
    };
  std::vector<TxnPtr> stores{ctrl.store(0, lines[0] * kLineBytes, pattern(64, 1), 1),
                             ctrl.store(1, lines[1] * kLineBytes, pattern(64, 2), 1)};
  wait_stores(env, stores);
  CmdPtr release = run_command(env, kSopRel, 1, false, kScopeSystem, 0x58, kStatusPoison);
  expect_record(env, release, 0x58, kStatusPoison, 2, "REL with both writes poisoned in one cycle");
  if (answered[0] == kNever || answered[1] == kNever) env.error("the two writes were not both planned");
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED | BTH_ERR_MORE, "ERR_STATUS after two reports in one cycle");
  expect_error_info(env, BTH_ERR_TYPE_POISON, 0, 1, kStatusPoison, lines[0], "two reports in one cycle");
  ctrl.expect(BTH_POISON_COUNT, ~0u, 2, "POISON_COUNT after two poisoned answers in one cycle");
  ctrl.expect(BTH_POISON_ADDR_LO, ~0u, static_cast<uint32_t>(lines[0] * kLineBytes), "POISON_ADDR_LO, link 0's");
  full_flush(env);
}

// Clearing ERR_STATUS bit 0 while a report arrives: the report is either
// counted as more (it came first) or captured anew, and never lost
TOP_TEST(top_ctrl_clear_race, 100000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  HomeAgent& home = *env.home[0];
  home.send_spurious(kMsgAck, 0x80 | 0x40);
  env.run(100);
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED, "ERR_STATUS after the first stray completion");
  int captured = 0;
  int counted = 0;
  for (int delay = 0; delay < 24; ++delay) {
    ctrl.write(BTH_ERR_STATUS, 0x7);
    home.send_spurious(kMsgAck, 0x80 | 0x41);
    env.run(100);
    ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED, "ERR_STATUS after a stray completion");
    home.send_spurious(kMsgAck, 0x80 | 0x42);
    env.run(static_cast<Cycle>(delay));
    ctrl.write(BTH_ERR_STATUS, BTH_ERR_CAPTURED);
    env.run(100);
    const uint32_t status = ctrl.read(BTH_ERR_STATUS);
    if (status == BTH_ERR_MORE)
      ++counted;
    else if (status & BTH_ERR_CAPTURED)
      ++captured;
    else
      env.error("a stray completion %d cycles before the clear of ERR_STATUS bit 0 was lost (ERR_STATUS %#x)", delay,
                status);
  }
  env.note("%d reports counted before the clear, %d captured at or after it", counted, captured);
  if (!counted || !captured) env.error("the sweep did not put the report on both sides of the clear");
}

// INV_RANGE ignores the context and scope fields
TOP_TEST(top_ctrl_inv_range_fields, 100000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  const uint64_t line = line_on_link(kLinks - 1, 260, 9);
  std::vector<TxnPtr> stores{ctrl.store(0, line * kLineBytes, pattern(16, 3), 1)};
  wait_stores(env, stores);
  CmdPtr range = ctrl.command(kSopInvRange, 5, true, kScopeDevice, 0x5C, (line - 2) * kLineBytes, 4);
  range->expected_status = kStatusOk;
  ctrl.complete(range);
  expect_record(env, range, 0x5C, kStatusOk, 1, "INV_RANGE staged with device scope and all contexts");
  env.cpu.write(line * kLineBytes + 32, pattern(8, 4));
  TxnPtr load = env.load(0, line * kLineBytes, 64, 1);
  env.wait(load);
  if (loaded_byte(load, 32) != pattern(8, 4)[0]) env.error("the line was still cached after INV_RANGE");
  full_flush(env);
}

// A release of one context through the command queue, then one through the
// scope-operation port: the second never completes first
TOP_TEST(top_ctrl_release_order_sources, 100000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  const uint64_t line = line_on_link(0, 270, 3);
  for (auto& agent : env.home)
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgWr && msg.line_addr == line) plan.extra_delay = 800;
    };
  std::vector<TxnPtr> stores{ctrl.store(0, line * kLineBytes, pattern(64, 5), 3)};
  wait_stores(env, stores);
  CmdPtr first = ctrl.command(kSopRel, 3, false, kScopeSystem, 0x5D);
  env.run(100);
  SopPtr second = env.release(3);
  Cycle posted = kNever;
  env.run_until([&] {
    if (posted == kNever && BTH_STATUS_CMPL_COUNT(ctrl.read(BTH_STATUS))) posted = env.now;
    return posted != kNever && second->done;
  }, 20000, "both releases");
  if (second->accepted >= posted) env.error("the port's REL was accepted after the queue's REL posted, so nothing was tested");
  if (second->done && posted != kNever && second->completed + 4 < posted)
    env.error("the port's REL of ctx 3 completed at %" PRIu64 ", before the queue's earlier REL posted at %" PRIu64,
              second->completed, posted);
  ctrl.complete(first);
  expect_record(env, first, 0x5D, kStatusOk, 1, "REL of ctx 3 through the queue");
  full_flush(env);
}

// The completion bit is a level, and the mask gates the pin
TOP_TEST(top_ctrl_interrupt, 100000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  CmdPtr cmd = ctrl.command(kSopRel, 2, false, kScopeDevice, 0x30);
  env.run_until([&] { return BTH_STATUS_CMPL_COUNT(ctrl.read(BTH_STATUS)) > 0; }, 2000, "the record");
  ctrl.expect(BTH_IRQ_STATUS, ~0u, BTH_IRQ_CMPL, "IRQ_STATUS with a record queued");
  check_irq_pin(env, false, "record queued, masked");
  ctrl.write(BTH_IRQ_MASK, 0xE);
  check_irq_pin(env, false, "record queued, other bits enabled");
  ctrl.write(BTH_IRQ_MASK, BTH_IRQ_CMPL);
  check_irq_pin(env, true, "record queued, enabled");
  ctrl.write(BTH_IRQ_STATUS, BTH_IRQ_CMPL);
  ctrl.expect(BTH_IRQ_STATUS, ~0u, BTH_IRQ_CMPL, "IRQ_STATUS bit 0 written with 1");
  check_irq_pin(env, true, "record queued, bit 0 written");
  ctrl.complete(cmd);
  expect_record(env, cmd, 0x30, kStatusOk, 0, "device-scope REL");

  // The doorbell pushes whatever its strobes, and the staged command stays
  ctrl.last = env.apb.write(BTH_CMD_DOORBELL, 0, 0);
  env.run_until([&] { return ctrl.last->done; }, 100, "a doorbell without strobes");
  if (ctrl.last->slverr) env.error("a doorbell without strobes answered PSLVERR");
  env.run(100);
  const uint32_t record = ctrl.read(BTH_CMPL_DATA);
  if (record != (BTH_CMPL_VALID | (0x30u << 16)))
    env.error("the command rung again without restaging posted %#010x, expected tag 0x30, ok, 0 lines", record);
  ctrl.expect(BTH_IRQ_STATUS, ~0u, 0, "IRQ_STATUS once popped");
  check_irq_pin(env, false, "queue empty");
  ctrl.write(BTH_IRQ_MASK, 0xF);
  check_irq_pin(env, false, "nothing pending, all enabled");

  // Device-scope operations of every kind post ok and 0 lines at once
  for (int op = kSopRel; op <= kSopRelAcq; ++op) {
    CmdPtr device = run_command(env, op, 1, op == kSopAcq, kScopeDevice, 0x31 + op, kStatusOk);
    expect_record(env, device, 0x31 + op, kStatusOk, 0, "device-scope command");
  }
  check_irq_pin(env, false, "every record popped");
}

// Reset in the middle of a command, with an access in the first cycles after it
TOP_TEST(top_ctrl_reset, 400000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  ctrl.check_pready = true;
  std::vector<TxnPtr> stores;
  for (int index = 0; index < 160; ++index)
    stores.push_back(ctrl.store(index % kPorts, (0xD00000 + static_cast<uint64_t>(index) * 9) * kLineBytes, pattern(64, index), 2));
  wait_stores(env, stores);
  ctrl.set_timeout(3000);
  ctrl.write(BTH_IRQ_MASK, 0xF);
  env.home[0]->send_spurious(kMsgAck, 0x80 | 0x7F);
  env.run(100);
  ctrl.expect(BTH_ERR_STATUS, ~0u, BTH_ERR_CAPTURED, "ERR_STATUS before reset");
  CmdPtr left = ctrl.command(kSopRel, 1, false, kScopeDevice, 0x4F);
  const int writes = ctrl.writes_seen;
  CmdPtr cut = ctrl.command(kSopRel, 2, false, kScopeSystem, 0x50);
  env.run_until([&] { return ctrl.writes_seen >= writes + 30; }, 20000, "30 writes of the release");
  if (env.pins.irq == false) env.error("bth_irq low with a record queued and enabled");

  // An access in the first cycle after reset waits for PREADY
  env.assert_reset();
  env.run(3);
  if (env.pins.irq) env.error("bth_irq high in reset");
  env.release_reset();
  ApbPtr early = env.apb.read(BTH_ID);
  env.run_until([&] { return early->done; }, 20, "the first access after reset");
  if (early->wait_states != 2 || early->slverr || early->rdata != register_map()[0].reset)
    env.error("first access after reset: %d wait states, PSLVERR %d, ID %#010x", early->wait_states, early->slverr,
              early->rdata);
  if (!cut->abandoned || !left->abandoned) env.error("commands in flight were not cut by the reset");
  for (const RegSpec& reg : register_map())
    if (reg.type != RegType::kWo) ctrl.expect(reg.offset, ~0u, reg.reset, reg.name);

  // A command rung during the init walk runs after it
  CmdPtr during = ctrl.command(kSopRel, 1, false, kScopeSystem, 0x51);
  ctrl.complete(during, kInitCycles + 4000);
  expect_record(env, during, 0x51, kStatusOk, 0, "REL rung during the init walk");
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake");

  // Second reset: the access phase falls in the first cycle of PREADY
  env.assert_reset();
  env.run(2);
  env.release_reset();
  env.run(2);
  ApbPtr mask = env.apb.write(BTH_IRQ_MASK, 0x5);
  env.run_until([&] { return mask->done; }, 20, "the access in the first ready cycle");
  if (mask->wait_states || mask->slverr) env.error("the write in the first ready cycle waited or failed");
  ctrl.expect(BTH_IRQ_MASK, ~0u, 0x5, "IRQ_MASK written in the first ready cycle");
  ctrl.expect(BTH_STATUS, ~0u, BTH_STATUS_RESET, "STATUS during the init walk");
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake");
  ctrl.expect(BTH_CMPL_DATA, ~0u, 0, "CMPL_DATA after reset");
  CmdPtr after = run_command(env, kSopRel, 2, false, kScopeSystem, 0x52, kStatusOk);
  expect_record(env, after, 0x52, kStatusOk, 0, "REL of ctx 2 after reset");
  full_flush(env);
}

// TIMEOUT, SCRUB and the address map written under traffic, as the
// specification's Configuration section allows
TOP_TEST(top_ctrl_config_traffic, 600000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  ctrl.exact_lines = false;
  TrafficConfig config;
  config.sys_load_pct = 5;
  config.sys_store_pct = 5;
  Traffic traffic(env, config);
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  env.run(1500);
  ctrl.set_timeout(20000);
  ctrl.write(BTH_SCRUB, 3);
  env.run(1500);
  ctrl.set_timeout(2000);
  ctrl.write(BTH_SCRUB, 1);
  CmdPtr mid = ctrl.command(kSopRel, 0, true, kScopeSystem, 0x70);
  // The window shrinks and the single-link map changes, away from every line
  // of the traffic, so no request changes its decode
  ctrl.write(BTH_HOST_LIMIT_HI, 0x00FF);
  if (kLinks == 1) {
    ctrl.write(BTH_SPLIT_LO, 0x10000000u);
    ctrl.write(BTH_MAP_CTRL, BTH_MAP_CTRL_SPLIT | BTH_MAP_CTRL_ILV_BIT(9));
  }
  CmdPtr acquire = ctrl.command(kSopAcq, 1, false, kScopeSystem, 0x71);
  env.run(3000);
  ctrl.complete(mid);
  ctrl.complete(acquire);
  ctrl.expect(BTH_TIMEOUT, ~0u, 2000, "TIMEOUT");
  ctrl.expect(BTH_SCRUB, ~0u, 1, "SCRUB");
  ctrl.expect(BTH_HOST_LIMIT_HI, ~0u, 0x00FF, "HOST_LIMIT_HI");
  ctrl.write(BTH_HOST_LIMIT_HI, BTH_HOST_LIMIT_HI_RESET);
  ctrl.write(BTH_MAP_CTRL, BTH_MAP_CTRL_RESET);
  ctrl.set_timeout(BTH_TIMEOUT_RESET);
  env.run(2000);
  traffic.stop();
  env.wait_idle(200000);
  CmdPtr last = run_command(env, kSopRelAcq, 0, true, kScopeSystem, 0x72);
  if (last->done && BTH_CMPL_STATUS(last->record) != kStatusOk) env.error("final REL_ACQ reported a failure");
  full_flush(env);
}

// The host window moved while the bridge is quiet: lines outside it are
// refused with DECERR, the high halves included
TOP_TEST(top_ctrl_host_window, 100000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  const uint64_t first_page = 0x14000;
  const uint64_t last_page = 0x1400F;
  ctrl.set_host_window(first_page, last_page);
  ctrl.expect(BTH_HOST_BASE_LO, ~0u, 0x14000000u, "HOST_BASE_LO");
  ctrl.expect(BTH_HOST_LIMIT_LO, ~0u, 0x1400F000u, "HOST_LIMIT_LO");
  ctrl.expect(BTH_HOST_LIMIT_HI, ~0u, 0, "HOST_LIMIT_HI");

  const uint64_t inside = (first_page + 3) << 12;
  const uint64_t outside[] = {(first_page - 1) << 12, (last_page + 1) << 12, ((first_page + 3) << 12) | (uint64_t{1} << 32),
                              ((first_page + 3) << 12) | (uint64_t{1} << 44)};
  std::vector<TxnPtr> txns;
  txns.push_back(ctrl.store(0, inside, pattern(64, 1), 1));
  for (uint64_t addr : outside) {
    txns.push_back(env.load(0, addr, 64, 1));
    txns.push_back(env.store(kPorts - 1, addr + 64, pattern(32, 2), 1));
  }
  env.wait_all(txns);
  for (size_t index = 1; index < txns.size(); ++index) {
    const TxnPtr& txn = txns[index];
    const int resp = txn->write ? txn->bresp : (txn->beats.empty() ? -1 : txn->beats[0].resp);
    if (resp != kRespDecerr) env.error("access to %#" PRIx64 " outside the host window answered %d", txn->ax.addr, resp);
  }
  expect_okay(env, txns[0], "store inside the host window");
  CmdPtr release = run_command(env, kSopRel, 1, false, kScopeSystem, 0x5A, kStatusOk);
  expect_record(env, release, 0x5A, kStatusOk, 1, "REL of the line inside the window");

  // Back to the whole address space
  ctrl.set_host_window(0, (uint64_t{1} << 36) - 1);
  for (uint32_t offset : {BTH_HOST_BASE_LO, BTH_HOST_BASE_HI, BTH_HOST_LIMIT_LO, BTH_HOST_LIMIT_HI})
    ctrl.expect(offset, ~0u, find_register(offset)->reset, find_register(offset)->name);
  TxnPtr load = env.load(0, outside[0], 64, 1);
  env.wait(load);
  expect_okay(env, load, "load once the window is whole again");
  full_flush(env);
}

// The home socket follows MAP_CTRL and SPLIT, changed while the bridge is
// quiet and followed by an acquire. Each map gets lines never used before, so
// no line has bytes at two homes.
TOP_TEST(top_ctrl_address_map, 300000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  struct Map {
    bool split;
    int bit;
    uint64_t page;
    uint64_t first_line;
    uint64_t stride;
  };
  const Map maps[] = {{false, 9, 0, 0x5D0000, 37},
                      {true, 6, 0x17000, 0x5BFF80, 17},
                      {false, 31, 0, 0x5E0000, 37},
                      {false, 6, 0, 0x5F0000, 37}};
  int tag = 0x10;
  for (const Map& map : maps) {
    ctrl.set_address_map(map.split, map.bit, map.page);
    ctrl.expect(BTH_MAP_CTRL, ~0u, (map.split ? BTH_MAP_CTRL_SPLIT : 0) | BTH_MAP_CTRL_ILV_BIT(map.bit), "MAP_CTRL");
    env.wait(env.acquire(0));
    int per_link[2] = {};
    std::vector<uint64_t> lines;
    for (int index = 0; index < 16; ++index) {
      lines.push_back(map.first_line + static_cast<uint64_t>(index) * map.stride);
      ++per_link[home_link(lines.back())];
    }
    if (kLinks > 1 && map.bit != 31 && (!per_link[0] || !per_link[1])) env.error("the lines of a map do not reach both homes");
    std::vector<TxnPtr> stores;
    for (size_t index = 0; index < lines.size(); index += 2)
      stores.push_back(ctrl.store(static_cast<int>(index) % kPorts, lines[index] * kLineBytes + 8, pattern(24, tag + static_cast<int>(index)), 2));
    wait_stores(env, stores);
    std::vector<TxnPtr> loads;
    for (uint64_t line : lines) loads.push_back(env.load(1 % kPorts, line * kLineBytes, 64, 2));
    env.wait_all(loads);
    CmdPtr release = run_command(env, kSopRel, 2, false, kScopeSystem, tag, kStatusOk);
    expect_record(env, release, tag, kStatusOk, static_cast<int>(stores.size()), "REL under a new address map");
    // The CPU's bytes go to both images, because the model's later checks of
    // these lines look them up under the maps still to come
    std::vector<uint8_t> cpu_bytes(kLineBytes);
    const std::vector<uint8_t> written = pattern(8, tag);
    std::copy(written.begin(), written.end(), cpu_bytes.begin() + 40);
    for (uint64_t line : lines)
      for (auto& home : env.home) home->cpu_write(line, uint64_t{0xFF} << 40, cpu_bytes.data());
    CmdPtr acquire = run_command(env, kSopAcq, 2, false, kScopeSystem, tag + 1, kStatusOk);
    loads.clear();
    for (uint64_t line : lines) loads.push_back(env.load(0, line * kLineBytes, 64, 2));
    env.wait_all(loads);
    for (size_t index = 0; index < lines.size(); ++index)
      if (loaded_byte(loads[index], 40) != pattern(8, tag)[0]) {
        env.error("line %#" PRIx64 " did not return its home's byte under the new map", lines[index]);
        break;
      }
    full_flush(env);
    tag += 2;
  }
  for (uint32_t offset : {BTH_MAP_CTRL, BTH_SPLIT_LO, BTH_SPLIT_HI})
    ctrl.expect(offset, ~0u, offset == BTH_MAP_CTRL ? BTH_MAP_CTRL_RESET : 0u, find_register(offset)->name);
}

// Random commands through the queue beside random traffic, popped at random
TOP_TEST(top_ctrl_random_commands, 600000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  ctrl.exact_lines = false;
  TrafficConfig config;
  config.sys_load_pct = 5;
  config.sys_store_pct = 5;
  config.release_permille = 2;
  config.acquire_permille = 2;
  Traffic traffic(env, config);
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  std::vector<CmdPtr> cmds;
  for (int round = 0; round < 60; ++round) {
    env.run(static_cast<Cycle>(env.rng.range(20, 400)));
    const int kind = env.rng.range(0, 9);
    const int ctx = env.rng.range(0, kContexts - 1);
    if (kind <= 3) {
      cmds.push_back(ctrl.command(kSopRel, ctx, false, kScopeSystem, round));
    } else if (kind == 4) {
      cmds.push_back(ctrl.command(kSopRel, ctx, true, kScopeSystem, round));
    } else if (kind == 5) {
      cmds.push_back(ctrl.command(kSopAcq, ctx, false, kScopeSystem, round));
    } else if (kind == 6) {
      cmds.push_back(ctrl.command(kSopRelAcq, ctx, env.rng.chance(30), kScopeSystem, round));
    } else if (kind <= 8) {
      const uint64_t line = 0x40000 + env.rng.below(224);
      cmds.push_back(ctrl.command(kSopInvRange, 0, false, kScopeSystem, round, line * kLineBytes,
                                  static_cast<uint32_t>(env.rng.range(1, 64))));
    } else {
      cmds.push_back(ctrl.command(env.rng.range(0, 2), ctx, env.rng.chance(30), kScopeDevice, round));
    }
    if (env.rng.chance(40))
      while (ctrl.pop_one()) {
      }
  }
  traffic.stop();
  ctrl.drain(200000);
  for (const CmdPtr& cmd : cmds)
    if (!cmd->done) env.error("command tag %#x never posted its record", cmd->op.tag);
  env.wait_idle(200000);
  full_flush(env);
}

// TIMEOUT lowered while a write waits for its answer: the write expires
// between the smaller T and 1.25 times the larger plus 16 cycles
TOP_TEST(top_ctrl_timeout_change, 100000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  const uint64_t line = line_on_link(0, 240, 3);
  Cycle arrival = kNever;
  for (auto& agent : env.home)
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgWr && msg.line_addr == line && arrival == kNever) {
        plan.kind = AnswerPlan::kLost;
        arrival = env.now;
      }
    };
  std::vector<TxnPtr> stores{ctrl.store(0, line * kLineBytes, pattern(64, 1), 2)};
  wait_stores(env, stores);
  CmdPtr release = ctrl.command(kSopRel, 2, false, kScopeSystem, 0x90);
  release->expected_status = kStatusTimeout;
  env.run_until([&] { return arrival != kNever; }, 2000, "the write of the release");
  env.run(100);
  ctrl.set_timeout(256);
  ctrl.complete(release, 20000);
  expect_record(env, release, 0x90, kStatusTimeout, 1, "REL whose write outlived the lowered TIMEOUT");
  const Cycle low = arrival + 256;
  const Cycle high = arrival + BTH_TIMEOUT_RESET + BTH_TIMEOUT_RESET / 4 + 16 + 64;
  if (release->done && (release->sop.completed < low || release->sop.completed > high))
    env.error("the write expired %" PRIu64 " cycles after it reached the link, outside %u to %u plus the record's way out",
              release->sop.completed - arrival, 256u, BTH_TIMEOUT_RESET + BTH_TIMEOUT_RESET / 4 + 16);
  if (release->done) env.note("the write expired within %" PRIu64 " cycles of reaching the link", release->sop.completed - arrival);
  ctrl.set_timeout(BTH_TIMEOUT_RESET);
  CmdPtr next = run_command(env, kSopRel, 2, false, kScopeSystem, 0x91, kStatusOk);
  expect_record(env, next, 0x91, kStatusOk, 0, "next REL of ctx 2");
}

// A write-through that times out, or is refused, under a range invalidation:
// the command and the next release of its context both report it
TOP_TEST(top_ctrl_inv_range_failed_write, 200000) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  ctrl.set_timeout(256);
  const uint64_t late = line_on_link(0, 230, 5);
  const uint64_t refused = line_on_link(0, 231, 6);
  Cycle late_arrival = kNever;
  for (auto& agent : env.home)
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op != kMsgWr) return;
      if (msg.line_addr == late && late_arrival == kNever) {
        plan.extra_delay = 2000;
        late_arrival = env.now;
      }
      // The refusal comes back inside the timeout, after the command is rung
      if (msg.line_addr == refused) {
        plan.kind = AnswerPlan::kErr;
        plan.extra_delay = 60;
      }
    };
  struct Phase {
    uint64_t line;
    int status;
    int tag;
  };
  for (const Phase& phase : {Phase{late, kStatusTimeout, 0x80}, Phase{refused, kStatusLinkErr, 0x82}}) {
    std::vector<TxnPtr> stores{ctrl.store(0, phase.line * kLineBytes, pattern(64, phase.tag), 1, kScopeSystem)};
    wait_stores(env, stores);
    const uint64_t page = phase.line & ~uint64_t{63};
    CmdPtr range = run_range(env, page * kLineBytes, 64, phase.tag, phase.status);
    expect_record(env, range, phase.tag, phase.status, 0, "INV_RANGE over a failed write-through");
    if (phase.line == late && late_arrival != kNever && range->sop.completed < late_arrival + 256)
      env.error("INV_RANGE completed before the write-through could time out");
    CmdPtr release = run_command(env, kSopRel, 1, false, kScopeSystem, phase.tag + 1, phase.status);
    expect_record(env, release, phase.tag + 1, phase.status, 0, "next REL of ctx 1");
    clear_errors(env);
  }
  env.run(2500);
  full_flush(env);
}

}  // namespace tb
