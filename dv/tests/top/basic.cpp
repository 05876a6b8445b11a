// Smoke, first access after reset, refused requests and device-scope operations
#include "helpers.h"

namespace tb {

TOP_TEST(top_smoke, 200000) {
  env.start();
  for (int link = 0; link < kLinks; ++link) {
    const uint64_t addr = line_on_link(link, 1) * kLineBytes;
    env.wait(env.load(0, addr, 64, 1));
    env.wait(env.store(0, addr + 8, pattern(16, 1), 1));
    env.wait(env.load(kPorts - 1, addr, 64, 1));
    expect_status(env, env.release(1), kStatusOk, "release of ctx 1");
    env.wait(env.acquire(1));
    env.wait(env.load(0, addr, 64, 2));
    env.wait(env.store(kPorts - 1, addr + 40, pattern(8, 2), 2, kScopeSystem));
    env.wait(env.load(0, addr, 64, 3, kScopeSystem));
  }
  full_flush(env);
}

// Requests wait at the ports through reset and are taken when ready first
// rises. Each must be served like any other.
TOP_TEST(top_first_access, 100000) {
  env.assert_reset();
  env.run(3);
  const uint64_t line = line_on_link(0, 2);
  TxnPtr store = env.store(0, line * kLineBytes, pattern(64, 3), 1);
  TxnPtr load = env.load(kPorts - 1, (line + 1) * kLineBytes, 64, 1);
  SopPtr release = env.release(2);
  env.release_reset();
  env.run_until([&] { return store->accepted != kNever && load->accepted != kNever; }, kInitCycles + 200,
                "acceptance of the first requests");
  env.note("first store accepted %" PRIu64 " cycles after reset, first load %" PRIu64, store->accepted - env.reset_released,
           load->accepted - env.reset_released);
  env.wait(store);
  env.wait(load);
  env.wait(release);
  expect_okay(env, store, "first store");
  expect_okay(env, load, "first load");
  expect_status(env, release, kStatusOk, "first release");
  env.wait(env.load(0, line * kLineBytes, 64, 1));
  expect_status(env, env.release(1), kStatusOk, "release of the first store");
  full_flush(env);
}

// Every refusal of the response table that the reset configuration can reach
TOP_TEST(top_refused_requests, 200000) {
  env.start();
  const uint64_t addr = line_on_link(0, 3) * kLineBytes;
  std::vector<TxnPtr> txns;
  auto read_with = [&](int user, int burst, int len) {
    AxPins ax;
    ax.id = 3;
    ax.addr = addr;
    ax.len = len;
    ax.size = 5;
    ax.burst = burst;
    ax.user = user;
    txns.push_back(env.read(0, ax));
  };
  auto write_with = [&](int user, int burst, int len, int size, uint64_t at, uint32_t strb) {
    AxPins ax;
    ax.id = 4;
    ax.addr = at;
    ax.len = len;
    ax.size = size;
    ax.burst = burst;
    ax.user = user;
    std::vector<uint8_t> data(static_cast<size_t>(len + 1) * kBeatBytes, 0x5A);
    txns.push_back(env.write(1 % kPorts, ax, data, std::vector<uint32_t>(static_cast<size_t>(len + 1), strb)));
  };
  if (kContexts < 16) {
    read_with(make_user(kContexts, kScopeDevice), kBurstIncr, 1);
    write_with(make_user(15, kScopeDevice), kBurstIncr, 3, 5, addr, 0xFFFFFFFFu);
  }
  read_with(make_user(1, 2), kBurstIncr, 0);
  read_with(make_user(1, 3), kBurstIncr, 1);
  read_with(make_user(1, kScopeDevice, kAtomAdd), kBurstIncr, 0);
  read_with(make_user(1, kScopeDevice), 3, 1);
  write_with(make_user(1, 2), kBurstIncr, 1, 5, addr, 0xFFFFFFFFu);
  write_with(make_user(1, kScopeDevice), 3, 1, 5, addr, 0xFFFFFFFFu);
  for (int op = 11; op < 16; ++op) write_with(make_user(1, kScopeDevice, op), kBurstIncr, 0, 2, addr, 0xFu);
  write_with(make_user(1, kScopeDevice, kAtomAdd), kBurstIncr, 1, 2, addr, 0xFu);     // AWLEN not 0
  write_with(make_user(1, kScopeDevice, kAtomAdd), kBurstIncr, 0, 1, addr, 0x3u);     // wrong size
  write_with(make_user(1, kScopeDevice, kAtomAdd), kBurstIncr, 0, 3, addr + 4, 0xFF0u);  // misaligned
  write_with(make_user(1, kScopeDevice, kAtomAdd), kBurstFixed, 0, 2, addr, 0xFu);    // not INCR
  write_with(make_user(1, kScopeDevice, kAtomAdd), kBurstIncr, 0, 2, addr, 0x7u);     // strobes short
  write_with(make_user(1, kScopeDevice, kAtomCas), kBurstIncr, 0, 2, addr, 0xFu);     // CAS at size 2
  env.wait_all(txns);
  for (const TxnPtr& txn : txns)
    if (!txn->done) env.error("a refused request did not complete");

  // Exclusive accesses are plain accesses answered OKAY
  AxPins ax;
  ax.id = 9;
  ax.addr = addr;
  ax.len = 1;
  ax.size = 5;
  ax.burst = kBurstIncr;
  ax.lock = 1;
  ax.user = make_user(1, kScopeDevice);
  TxnPtr exclusive_read = env.read(0, ax);
  TxnPtr exclusive_write = env.write(0, ax, pattern(64, 4), {0xFFFFFFFFu, 0xFFFFFFFFu});
  env.wait(exclusive_read);
  env.wait(exclusive_write);

  // Nothing refused was performed, and the port still works
  env.wait(env.load(0, addr, 64, 2));
  full_flush(env);
}

// Device-scope operations and INV_RANGE on this port complete at once
TOP_TEST(top_scope_device_ops, 100000) {
  env.start();
  env.wait(env.store(0, line_on_link(0, 4) * kLineBytes, pattern(64, 5), 1));
  std::vector<SopPtr> ops;
  for (int op = 0; op < 4; ++op) {
    ops.push_back(env.scope_op(op, 1, false, kScopeDevice));
    ops.push_back(env.scope_op(op, 2, true, kScopeDevice));
  }
  ops.push_back(env.scope_op(kSopInvRange, 1, false, kScopeSystem));
  for (const SopPtr& op : ops) {
    env.wait(op);
    env.note("scope op %d scope %d completed %" PRIu64 " cycles after acceptance", op->op.op, op->op.scope,
             op_latency(op));
  }
  full_flush(env);
}

}  // namespace tb
