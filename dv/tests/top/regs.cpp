// Register port: reset values, commands and error capture
#include "helpers.h"
#include "traffic.h"

namespace tb {

namespace {

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegStatus = 0x004;
constexpr uint32_t kRegCmdOp = 0x010;
constexpr uint32_t kRegCmdBaseLo = 0x014;
constexpr uint32_t kRegCmdBaseHi = 0x018;
constexpr uint32_t kRegCmdLen = 0x01C;
constexpr uint32_t kRegDoorbell = 0x020;
constexpr uint32_t kRegCmplData = 0x030;
constexpr uint32_t kRegHostBaseLo = 0x040;
constexpr uint32_t kRegHostBaseHi = 0x044;
constexpr uint32_t kRegHostLimitLo = 0x048;
constexpr uint32_t kRegHostLimitHi = 0x04C;
constexpr uint32_t kRegMapCtrl = 0x050;
constexpr uint32_t kRegTimeout = 0x060;
constexpr uint32_t kRegScrub = 0x064;
constexpr uint32_t kRegErrStatus = 0x080;
constexpr uint32_t kRegErrInfo = 0x084;
constexpr uint32_t kRegErrAddrLo = 0x088;
constexpr uint32_t kRegDropCount = 0x0A0;
constexpr uint32_t kRegIrqStatus = 0x0C0;
constexpr uint32_t kRegIrqMask = 0x0C4;

ApbPtr apb_read(Env& env, uint32_t addr) {
  ApbPtr txn = env.apb.read(addr);
  env.run_until([&] { return txn->done; }, 100, "an APB read");
  if (txn->wait_states) env.error("APB read of %#x took %d wait states", addr, txn->wait_states);
  return txn;
}

ApbPtr apb_write(Env& env, uint32_t addr, uint32_t data) {
  ApbPtr txn = env.apb.write(addr, data);
  env.run_until([&] { return txn->done; }, 100, "an APB write");
  if (txn->wait_states) env.error("APB write of %#x took %d wait states", addr, txn->wait_states);
  return txn;
}

void expect_register(Env& env, uint32_t addr, uint32_t mask, uint32_t expected, const char* name) {
  ApbPtr txn = apb_read(env, addr);
  if (txn->slverr) env.error("%s: read answered PSLVERR", name);
  if ((txn->rdata & mask) != expected)
    env.error("%s: read %#010x, expected %#010x under mask %#010x", name, txn->rdata, expected, mask);
}

uint32_t cmd_op(int op, int ctx, bool all, int scope, int tag) {
  return static_cast<uint32_t>((op & 3) | ((all ? 1 : 0) << 4) | ((ctx & 15) << 8) | ((scope & 1) << 16) | ((tag & 0xFF) << 24));
}

// Pops completion records until one arrives
uint32_t wait_record(Env& env, Cycle limit) {
  const Cycle start = env.now;
  while (env.now - start < limit) {
    ApbPtr txn = apb_read(env, kRegCmplData);
    if (txn->rdata >> 31) return txn->rdata;
    env.run(20);
  }
  env.error("no completion record within %llu cycles", static_cast<unsigned long long>(limit));
  return 0;
}

}  // namespace

TOP_TEST(top_regs_reset_values, 100000) {
  env.start();
  const uint32_t id = 0x02u | (static_cast<uint32_t>(kPorts) << 8) | (static_cast<uint32_t>(kSlices) << 12) |
                      (static_cast<uint32_t>(kLinks) << 16) | (static_cast<uint32_t>(kContexts) << 20);
  expect_register(env, kRegId, 0x01FFFFFF, id, "ID");
  expect_register(env, kRegStatus, 0x7F0107, 0x1u | (((1u << kLinks) - 1) << 1) | (64u << 16), "STATUS");
  expect_register(env, kRegHostBaseLo, 0xFFFFF000, 0, "HOST_BASE_LO");
  expect_register(env, kRegHostBaseHi, 0xFFFF, 0, "HOST_BASE_HI");
  expect_register(env, kRegHostLimitLo, 0xFFFFF000, 0xFFFFF000, "HOST_LIMIT_LO");
  expect_register(env, kRegHostLimitHi, 0xFFFF, 0xFFFF, "HOST_LIMIT_HI");
  expect_register(env, kRegMapCtrl, 0x1F01, 6u << 8, "MAP_CTRL");
  expect_register(env, kRegTimeout, 0xFFFFFF, 4096, "TIMEOUT");
  expect_register(env, kRegScrub, 0x3, 0, "SCRUB");
  expect_register(env, kRegErrStatus, 0x7, 0, "ERR_STATUS");
  expect_register(env, kRegIrqMask, 0xF, 0, "IRQ_MASK");
  expect_register(env, kRegCmplData, 0xFFFFFFFF, 0, "CMPL_DATA of an empty queue");
  expect_register(env, kRegDropCount, 0xFFFFFFFF, 0, "DROP_COUNT");
  apb_write(env, kRegTimeout, 10);
  expect_register(env, kRegTimeout, 0xFFFFFF, 64, "TIMEOUT written below 64");
  ApbPtr unlisted = apb_read(env, 0x100);
  if (!unlisted->slverr || unlisted->rdata) env.error("an unlisted address did not read 0 with PSLVERR");
  if (env.pins.irq) env.error("interrupt raised with every source masked");
}

// A release through the command queue posts its record, and raises the
// interrupt when enabled
TOP_TEST(top_regs_command_release, 100000) {
  env.start();
  env.wait(env.store(0, line_on_link(0, 50) * kLineBytes, pattern(64, 1), 3));
  apb_write(env, kRegIrqMask, 0x1);
  apb_write(env, kRegCmdOp, cmd_op(kSopRel, 3, false, kScopeSystem, 0x41));
  apb_write(env, kRegDoorbell, 1);
  env.run_until([&] { return env.pins.irq; }, 20000, "the interrupt of a posted completion");
  const uint32_t record = wait_record(env, 20000);
  if (((record >> 16) & 0xFF) != 0x41 || ((record >> 24) & 3) != kStatusOk || (record & 0xFFFF) != 1)
    env.error("completion record %#010x, expected tag 0x41, status ok and 1 line", record);
  expect_register(env, kRegCmplData, 0xFFFFFFFF, 0, "CMPL_DATA after the pop");
  expect_register(env, kRegIrqStatus, 0x1, 0, "IRQ_STATUS with the completion queue empty");
  if (env.pins.irq) env.error("interrupt still raised with the completion queue empty");
}

// S1: INV_RANGE waits for a writeback of an evicted line of its range
TOP_TEST(top_s1_inv_range_evicted, 200000) {
  env.start();
  const uint64_t line = 0xE00000;
  Cycle victim_write = kNever;
  env.home[0]->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
    if (msg.op == kMsgWr && msg.line_addr == line && victim_write == kNever) {
      plan.extra_delay = 1500;
      victim_write = env.now;
    }
  };
  env.wait(env.store(0, line * kLineBytes, pattern(64, 1), 1));
  std::vector<TxnPtr> stores;
  for (int way = 1; way <= 16; ++way)
    stores.push_back(env.store(0, (line + (static_cast<uint64_t>(way) << 15)) * kLineBytes, pattern(64, way), 2));
  env.wait_all(stores);
  env.run_until([&] { return victim_write != kNever; }, 2000, "the writeback of the evicted line");
  const uint64_t base = line * kLineBytes;
  apb_write(env, kRegCmdBaseLo, static_cast<uint32_t>(base & 0xFFFFFFC0u));
  apb_write(env, kRegCmdBaseHi, static_cast<uint32_t>(base >> 32));
  apb_write(env, kRegCmdLen, 64);
  apb_write(env, kRegCmdOp, cmd_op(kSopInvRange, 0, false, kScopeSystem, 0x42));
  apb_write(env, kRegDoorbell, 1);
  const uint32_t record = wait_record(env, 20000);
  if (((record >> 16) & 0xFF) != 0x42) env.error("completion record %#010x, expected tag 0x42", record);
  if (victim_write != kNever && env.now <= victim_write + 144 + 1500)
    env.error("INV_RANGE completed before the writeback of its evicted line was acknowledged");
  full_flush(env);
}

// The first failed write is captured with its type, link, context and line
TOP_TEST(top_regs_error_capture, 100000) {
  env.start();
  const uint64_t line = line_on_link(0, 52);
  bool failed = false;
  env.home[0]->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
    if (msg.op == kMsgWr && msg.line_addr == line && !failed) {
      plan.kind = AnswerPlan::kErr;
      failed = true;
    }
  };
  env.wait(env.store(0, line * kLineBytes, pattern(64, 1), 5));
  expect_status(env, env.release(5), kStatusLinkErr, "release with a refused write");
  expect_register(env, kRegErrStatus, 0x1, 0x1, "ERR_STATUS");
  expect_register(env, kRegErrInfo, 0x30F1F, 0x1u | (5u << 8) | (static_cast<uint32_t>(kStatusLinkErr) << 16), "ERR_INFO");
  expect_register(env, kRegErrAddrLo, 0xFFFFFFC0u, static_cast<uint32_t>(line * kLineBytes) & 0xFFFFFFC0u, "ERR_ADDR_LO");
  apb_write(env, kRegErrStatus, 0x7);
  expect_register(env, kRegErrStatus, 0x7, 0, "ERR_STATUS after clearing");
  full_flush(env);
}

// R6: answers that reach the bridge before LRST_ACK are counted
TOP_TEST(top_regs_drop_count, 200000) {
  env.start();
  for (auto& agent : env.home) agent->config.latency = 600;
  TrafficConfig config;
  Traffic traffic(env, config);
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  env.run(2000);
  traffic.stop();
  env.assert_reset();
  env.run(2);
  env.release_reset();
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake");
  uint32_t expected = 0;
  for (int link = 0; link < kLinks; ++link)
    expected |= static_cast<uint32_t>(env.home[static_cast<size_t>(link)]->drops_counted & 0xFFFF) << (16 * link);
  if (!expected) env.error("no answer reached the bridge before LRST_ACK, so the case was not exercised");
  expect_register(env, kRegDropCount, 0xFFFFFFFF, expected, "DROP_COUNT");
  expect_register(env, kRegErrStatus, 0x1, 0x1, "ERR_STATUS after dropped completions");
  expect_register(env, kRegErrInfo, 0xF, 5, "ERR_INFO type of a completion dropped before LRST_ACK");
}

}  // namespace tb
