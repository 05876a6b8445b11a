// Limits of the interface: the longest bursts, a set at its pin limit,
// atomics held at the atomic unit and every host read ID in use
#include "helpers.h"

namespace tb {

namespace {

// Lines of one slice, one set and one link, starting at `first`. The set bits
// of a line address sit below bit 10 in both builds.
std::vector<uint64_t> lines_of_one_set(uint64_t first, int count) {
  std::vector<uint64_t> lines;
  for (uint64_t line = first; static_cast<int>(lines.size()) < count; line += 1024) {
    if (line_slice(line) == line_slice(first) && home_link(line) == home_link(first)) lines.push_back(line);
  }
  return lines;
}

// Lines of one slice in different sets of one data bank. The bank is the low
// three set bits, which sit below bit 4 of a line address in both builds.
std::vector<uint64_t> lines_of_one_bank(uint64_t first, int count) {
  std::vector<uint64_t> lines;
  for (uint64_t line = first; static_cast<int>(lines.size()) < count; line += 16) {
    if (line_slice(line) == line_slice(first)) lines.push_back(line);
  }
  return lines;
}

}  // namespace

// 256-beat bursts: an INCR write and read of 16-byte beats over a whole 4 KiB
// page, and a FIXED read of one line
TOP_TEST(top_long_bursts, 400000) {
  env.start();
  const uint64_t base = line_on_link(0, 48) * kLineBytes;
  constexpr int kBeats = 256;
  constexpr int kNarrowBytes = 16;

  AxPins ax;
  ax.id = 5;
  ax.addr = base;
  ax.len = kBeats - 1;
  ax.size = 4;
  ax.burst = kBurstIncr;
  ax.user = make_user(1, kScopeDevice);
  std::vector<uint8_t> data(static_cast<size_t>(kBeats) * kBeatBytes, 0);
  std::vector<uint32_t> strobes;
  for (int beat = 0; beat < kBeats; ++beat) {
    const int lane = static_cast<int>((base + static_cast<uint64_t>(beat) * kNarrowBytes) % kBeatBytes);
    const std::vector<uint8_t> bytes = pattern(kNarrowBytes, beat + 7);
    for (int index = 0; index < kNarrowBytes; ++index)
      data[static_cast<size_t>(beat * kBeatBytes + lane + index)] = bytes[static_cast<size_t>(index)];
    strobes.push_back(0xFFFFu << lane);
  }
  TxnPtr write = env.write(0, ax, data, strobes);
  env.wait(write, 50000);
  expect_okay(env, write, "256-beat INCR write");

  ax.id = 6;
  TxnPtr read = env.read(kPorts - 1, ax);
  AxPins fixed = ax;
  fixed.id = 7;
  fixed.addr = base + 3 * kLineBytes;
  fixed.size = 5;
  fixed.burst = kBurstFixed;
  TxnPtr fixed_read = env.read(0, fixed);
  env.wait(read, 50000);
  env.wait(fixed_read, 50000);
  expect_okay(env, read, "256-beat INCR read");
  expect_okay(env, fixed_read, "256-beat FIXED read");
  for (const TxnPtr& txn : {read, fixed_read}) {
    if (txn->done && static_cast<int>(txn->beats.size()) != kBeats)
      env.error("read id %d returned %zu beats, expected %d", txn->ax.id, txn->beats.size(), kBeats);
  }

  expect_status(env, env.release(1), kStatusOk, "release of the page");
  full_flush(env);
}

// Twelve misses to one set, sent faster than the home answers, so that the
// set reaches its limit of pinned ways while later misses look it up
TOP_TEST(top_set_pin_limit, 200000) {
  env.start();
  const std::vector<uint64_t> lines = lines_of_one_set(line_on_link(0, 52), 12);
  std::vector<TxnPtr> loads;
  for (size_t index = 0; index < lines.size(); ++index) {
    loads.push_back(env.load(static_cast<int>(index) % kPorts, lines[index] * kLineBytes, 64, 1, kScopeDevice,
                             static_cast<int>(16 + index)));
  }
  env.wait_all(loads);
  for (const TxnPtr& load : loads) expect_okay(env, load, "load of a line of the pinned set");

  // The same lines again, now as hits and stores
  std::vector<TxnPtr> again;
  for (size_t index = 0; index < lines.size(); ++index) {
    again.push_back(env.store(static_cast<int>(index + 1) % kPorts, lines[index] * kLineBytes + 8,
                              pattern(8, static_cast<int>(index)), 1));
    again.push_back(env.load(static_cast<int>(index) % kPorts, lines[index] * kLineBytes, 64, 1));
  }
  env.wait_all(again);
  for (const TxnPtr& txn : again) expect_okay(env, txn, "access of the pinned set after its fills");
  expect_status(env, env.release(1), kStatusOk, "release of the set");
  full_flush(env);
}

// Device-scope atomics from every port to lines of different sets in one
// data bank, so that they follow each other closely and wait at the atomic unit
TOP_TEST(top_atomics_one_bank, 300000) {
  env.start();
  const std::vector<uint64_t> lines = lines_of_one_bank(line_on_link(1 % kLinks, 56), 6);
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < lines.size(); ++index)
    stores.push_back(env.store(0, lines[index] * kLineBytes, pattern(64, static_cast<int>(index)), 2));
  env.wait_all(stores);

  constexpr int kRounds = 8;
  const int ops[] = {kAtomAdd, kAtomUmax, kAtomXor, kAtomSmin, kAtomCas, kAtomXchg};
  std::vector<TxnPtr> atomics;
  for (int round = 0; round < kRounds; ++round) {
    for (int port = 0; port < kPorts; ++port) {
      const size_t which = static_cast<size_t>(round * kPorts + port);
      const uint64_t line = lines[which % lines.size()];
      const int op = ops[which % (sizeof(ops) / sizeof(ops[0]))];
      const int bytes = (which & 1) ? 8 : 4;
      const int offset = static_cast<int>((which * 16) % 64);
      atomics.push_back(env.atomic(port, line * kLineBytes + static_cast<uint64_t>(offset), op, bytes,
                                   0x0101010101010101ull * (which + 1), 0x5A5A5A5A5A5A5A5Aull, 2, kScopeDevice,
                                   static_cast<int>(40 + which)));
    }
  }
  env.wait_all(atomics);
  for (const TxnPtr& atomic : atomics) expect_okay(env, atomic, "atomic to the shared bank");
  expect_status(env, env.release(2), kStatusOk, "release of the atomics' lines");
  full_flush(env);
}

// Host reads alone while the memory holds its answers: the master stops at
// the 63 read IDs, and every read is answered once the memory lets go
TOP_TEST(top_host_read_ids_all_used, 200000) {
  env.start();
  env.gmem.config.hold = true;
  constexpr uint64_t kRegion = 0x1000000 + 0x2000;
  std::vector<HostReqPtr> reads;
  for (int index = 0; index < 70; ++index)
    reads.push_back(env.host[static_cast<size_t>(index % kLinks)]->read(kRegion + static_cast<uint64_t>(index)));
  env.run_until([&] { return env.now > env.gmem.last_request + 400 && env.gmem.outstanding() > 0; }, 20000,
                "the master to stop issuing");
  if (env.gmem.outstanding() != 63)
    env.error("the master stopped at %d reads outstanding, the specification gives read IDs 1 to 63",
              env.gmem.outstanding());

  env.gmem.config.hold = false;
  env.run_until(
      [&] {
        for (const HostReqPtr& read : reads)
          if (!read->done) return false;
        return env.gmem.idle();
      },
      40000, "every host read answered");
  env.host_model.check_end();
}

}  // namespace tb
