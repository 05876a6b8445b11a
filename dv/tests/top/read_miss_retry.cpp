// Random read misses that keep every MSHR busy, for the retry bound of the
// slices' checker
#include <algorithm>
#include <set>

#include "helpers.h"

namespace tb {

// Device-scope loads of ctx 0, each to a new random line of a 4 Mi-line
// region and with a new ID, with 128 lines outstanding on every port and
// every read answered DATA after exactly 144 cycles. The seed picks the
// address set. The checker's retry bound, the model's data and every
// response are checked.
TOP_TEST(top_read_miss_retry_bound, 300000) {
  constexpr int kLoads = 3200;
  constexpr uint64_t kFirstLine = 0x10000000;
  constexpr uint64_t kRegionLines = 0x400000;
  env.start();
  for (auto& port : env.gpu) port->config.max_outstanding = 128;
  for (auto& agent : env.home) agent->config.latency = 144;

  std::set<uint64_t> used;
  std::vector<TxnPtr> loads;
  for (int index = 0; index < kLoads; ++index) {
    uint64_t line;
    do {
      line = kFirstLine + env.rng.below(kRegionLines);
    } while (!used.insert(line).second);
    loads.push_back(env.load(index % kPorts, line * kLineBytes, kLineBytes, 0, kScopeDevice, (index / kPorts) % 256));
  }
  env.wait_all(loads, 200000);

  int failed = 0;
  Cycle slowest = 0;
  for (const TxnPtr& load : loads) {
    bool good = load->done && load->beats.size() == 2;
    for (size_t beat = 0; good && beat < load->beats.size(); ++beat) {
      const ReadBeat& data = load->beats[beat];
      good = data.resp == kRespOkay;
      for (int lane = 0; good && lane < kBeatBytes; ++lane)
        good = data.data[lane] == env.cpu.read(load->ax.addr + beat * kBeatBytes + static_cast<uint64_t>(lane));
    }
    if (!good && failed++ < 4)
      env.error("load of %#" PRIx64 " on port %d did not complete with OKAY and the home's bytes", load->ax.addr,
                load->port);
    if (load->done) slowest = std::max(slowest, load->done_time - load->accepted);
  }
  env.note("%d loads, the slowest took %" PRIu64 " cycles from AR to its last beat", kLoads, slowest);
  full_flush(env);
}

}  // namespace tb
