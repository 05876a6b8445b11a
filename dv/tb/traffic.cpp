// Random scoped traffic
#include "traffic.h"

#include "env.h"

namespace tb {

Traffic::Traffic(Env& env, const TrafficConfig& config) : env_(env), config_(config) {
  if (config_.contexts.empty())
    for (int ctx = 0; ctx < kContexts; ++ctx) config_.contexts.push_back(ctx);
  if (config_.lines.empty())
    for (uint64_t line = 0; line < 256; ++line) config_.lines.push_back(0x40000 + line);
}

int Traffic::pick_ctx() { return config_.contexts[env_.rng.below(config_.contexts.size())]; }

TxnPtr Traffic::random_access(int port) {
  Random& rng = env_.rng;
  const uint64_t line = config_.lines[rng.below(config_.lines.size())];
  const uint64_t page = (line * kLineBytes) & ~uint64_t{0xFFF};
  const int ctx = pick_ctx();
  ++issued;

  // Kind of access
  int roll = static_cast<int>(rng.below(static_cast<uint64_t>(config_.load_pct + config_.store_pct +
                                                              config_.sys_load_pct + config_.sys_store_pct +
                                                              config_.atomic_pct)));
  enum { kLoad, kStore, kSysLoad, kSysStore, kAtomic } kind = kLoad;
  if ((roll -= config_.load_pct) < 0)
    kind = kLoad;
  else if ((roll -= config_.store_pct) < 0)
    kind = kStore;
  else if ((roll -= config_.sys_load_pct) < 0)
    kind = kSysLoad;
  else if ((roll -= config_.sys_store_pct) < 0)
    kind = kSysStore;
  else
    kind = kAtomic;

  if (kind == kAtomic) {
    const int op = rng.range(kAtomAdd, kAtomCas);
    const int bytes = rng.chance(50) ? 4 : 8;
    const int span = op == kAtomCas ? 2 * bytes : bytes;
    uint64_t offset = rng.below(kLineBytes / static_cast<uint64_t>(span)) * static_cast<uint64_t>(span);
    // Atomics keep to bytes the GPU owns
    while (((config_.gpu_lane_mask >> offset) & ((uint64_t{1} << bytes) - 1)) != ((uint64_t{1} << bytes) - 1) &&
           offset > 0)
      offset -= static_cast<uint64_t>(span);
    const int scope = rng.chance(50) ? kScopeDevice : kScopeSystem;
    const int id = 128 + static_cast<int>(rng.below(static_cast<uint64_t>(config_.id_count)));
    return env_.atomic(port, line * kLineBytes + offset, op, bytes, rng.next(), rng.next(), ctx, scope, id);
  }

  // Burst shape
  AxPins ax;
  ax.id = static_cast<int>(rng.below(static_cast<uint64_t>(config_.id_count)));
  ax.lock = rng.chance(config_.lock_pct) ? 1 : 0;
  ax.cache = static_cast<int>(rng.below(16));
  ax.prot = static_cast<int>(rng.below(8));
  ax.qos = static_cast<int>(rng.below(16));
  ax.size = rng.chance(config_.narrow_pct) ? static_cast<int>(rng.below(5)) : 5;
  const uint64_t beat_bytes = uint64_t{1} << ax.size;
  const int shape = static_cast<int>(rng.below(100));
  ax.burst = shape < config_.wrap_pct                       ? kBurstWrap
             : shape < config_.wrap_pct + config_.fixed_pct ? kBurstFixed
                                                            : kBurstIncr;
  const bool multi = rng.chance(config_.burst_pct);
  uint64_t addr = line * kLineBytes + rng.below(kLineBytes);
  if (ax.burst == kBurstWrap) {
    static const int kWrapLens[4] = {1, 3, 7, 15};
    ax.len = kWrapLens[rng.below(4)];
    addr &= ~(beat_bytes - 1);
  } else if (ax.burst == kBurstFixed) {
    ax.len = multi ? rng.range(1, 3) : 0;
  } else {
    ax.len = multi ? rng.range(1, config_.max_len) : 0;
    const uint64_t aligned = addr & ~(beat_bytes - 1);
    const int fit = static_cast<int>((page + 0x1000 - aligned) / beat_bytes) - 1;
    if (ax.len > fit) ax.len = fit;
  }
  ax.addr = addr;

  int scope = (kind == kSysLoad || kind == kSysStore) ? kScopeSystem : kScopeDevice;
  int user_ctx = ctx;
  int user_atom = 0;
  if (rng.chance(config_.bad_pct)) {
    switch (rng.below(4)) {
      case 0:
        if (kContexts < 16) user_ctx = kContexts + static_cast<int>(rng.below(static_cast<uint64_t>(16 - kContexts)));
        else scope = 2;
        break;
      case 1:
        scope = 2 + static_cast<int>(rng.below(2));
        break;
      case 2:
        ax.burst = 3;
        break;
      default:
        if (kind == kLoad || kind == kSysLoad)
          user_atom = rng.range(1, 15);
        else
          scope = 3;
        break;
    }
  }

  if (kind == kLoad || kind == kSysLoad) {
    ax.user = make_user(user_ctx, scope, user_atom);
    return env_.read(port, ax);
  }

  ax.user = make_user(user_ctx, scope, 0);
  std::vector<uint8_t> data(static_cast<size_t>(ax.len + 1) * kBeatBytes);
  std::vector<uint32_t> strb(static_cast<size_t>(ax.len + 1));
  for (uint8_t& byte : data) byte = rng.byte();
  const bool holes = rng.chance(config_.strobe_hole_pct);
  for (int beat = 0; beat <= ax.len; ++beat) {
    const BeatLanes lanes = beat_lanes(ax, beat);
    const uint64_t base = lanes.addr & ~uint64_t{kBeatBytes - 1};
    for (int lane = lanes.low; lane <= lanes.high; ++lane) {
      const int offset = static_cast<int>((base + static_cast<uint64_t>(lane)) & 63);
      if (!((config_.gpu_lane_mask >> offset) & 1)) continue;
      if (holes && rng.chance(25)) continue;
      strb[static_cast<size_t>(beat)] |= 1u << lane;
    }
  }
  return env_.write(port, ax, data, strb);
}

void Traffic::tick() {
  if (!enabled_ || env_.in_reset() || !env_.links_up()) return;
  Random& rng = env_.rng;
  for (int port = 0; port < kPorts; ++port) {
    if (!((config_.port_mask >> port) & 1)) continue;
    GpuPort& driver = *env_.gpu[static_cast<size_t>(port)];
    if (driver.queued() < 2 && driver.outstanding() + driver.queued() < config_.outstanding) random_access(port);
  }
  if (env_.sop.open() >= config_.sop_outstanding) return;
  if (rng.permille(config_.release_permille)) {
    env_.scope_op(kSopRel, pick_ctx());
    ++ops;
  } else if (rng.permille(config_.all_release_permille)) {
    env_.scope_op(kSopRel, 0, true);
    ++ops;
  } else if (rng.permille(config_.acquire_permille)) {
    env_.scope_op(kSopAcq, pick_ctx());
    ++ops;
  } else if (rng.permille(config_.rel_acq_permille)) {
    env_.scope_op(kSopRelAcq, pick_ctx(), rng.chance(20));
    ++ops;
  } else if (rng.permille(config_.device_op_permille)) {
    env_.scope_op(static_cast<int>(rng.below(4)), pick_ctx(), rng.chance(20),
                  rng.chance(50) ? kScopeDevice : kScopeSystem);
    ++ops;
  }
}

}  // namespace tb
