// Shared steps of the directed top-level tests
#pragma once

#include <cinttypes>
#include <vector>

#include "env.h"

namespace tb {

inline std::vector<uint8_t> pattern(int count, int seed) {
  std::vector<uint8_t> bytes(static_cast<size_t>(count));
  for (int index = 0; index < count; ++index) bytes[static_cast<size_t>(index)] = static_cast<uint8_t>(seed * 37 + index * 11 + 1);
  return bytes;
}

inline std::vector<uint8_t> filled(int count, uint8_t value) { return std::vector<uint8_t>(static_cast<size_t>(count), value); }

// Line address on the given link, in page `page` of a test region
inline uint64_t line_on_link(int link, uint64_t page, int line_in_page = 0) {
  uint64_t line = 0x500000 + page * 64 + static_cast<uint64_t>(line_in_page);
  if (home_link(line) != link) line += 64;
  return line;
}

inline void expect_status(Env& env, const SopPtr& op, int status, const char* what) {
  env.wait(op, 50000);
  if (!op->done) {
    env.error("%s: the operation did not complete", what);
    return;
  }
  if (op->cmpl.status != status)
    env.error("%s: completion status %d, expected %d", what, op->cmpl.status, status);
}

inline void expect_okay(Env& env, const TxnPtr& txn, const char* what) {
  if (!txn->done) {
    env.error("%s: the request did not complete", what);
    return;
  }
  const int resp = txn->write ? txn->bresp : (txn->beats.empty() ? -1 : txn->beats[0].resp);
  if (resp != kRespOkay) env.error("%s: response %d, expected OKAY", what, resp);
}

// ERR_INFO and ERR_ADDR of the captured report
inline void expect_error_info(Env& env, int type, int link, int ctx, int status, uint64_t line, const char* what) {
  const uint32_t info = env.ctrl.read(BTH_ERR_INFO);
  const uint32_t expected = static_cast<uint32_t>(type) | (static_cast<uint32_t>(link) << 4) |
                            (static_cast<uint32_t>(ctx) << 8) | (static_cast<uint32_t>(status) << 16);
  if (info != expected) env.error("%s: ERR_INFO %#010x, expected %#010x", what, info, expected);
  const uint64_t addr = line * kLineBytes;
  env.ctrl.expect(BTH_ERR_ADDR_LO, ~0u, static_cast<uint32_t>(addr) & 0xFFFFFFC0u, what);
  env.ctrl.expect(BTH_ERR_ADDR_HI, ~0u, static_cast<uint32_t>(addr >> 32) & 0xFFFFu, what);
}

// Cycles from acceptance to completion of a scope operation
inline Cycle op_latency(const SopPtr& op) { return op->completed - op->accepted; }

inline void full_flush(Env& env) {
  env.wait_idle(200000);
  env.wait(env.release(0, true), 100000);
}

}  // namespace tb
