// AXI4 burst addressing
#include "axi_txn.h"

namespace tb {

BeatLanes beat_lanes(const AxPins& ax, int beat) {
  const uint64_t bytes = uint64_t{1} << ax.size;
  const uint64_t aligned = ax.addr & ~(bytes - 1);
  uint64_t addr = ax.addr;
  if (ax.burst == kBurstIncr) {
    addr = beat == 0 ? ax.addr : aligned + beat * bytes;
  } else if (ax.burst == kBurstWrap) {
    const uint64_t span = bytes * (ax.len + 1);
    const uint64_t base = ax.addr & ~(span - 1);
    addr = base + ((ax.addr - base) + beat * bytes) % span;
  }
  BeatLanes lanes;
  lanes.addr = addr;
  lanes.low = static_cast<int>(addr % kBeatBytes);
  lanes.high = static_cast<int>((addr & ~(bytes - 1)) % kBeatBytes + bytes - 1);
  return lanes;
}

void gather_lines(AxiTxn& txn) {
  txn.lines.clear();
  for (int beat = 0; beat <= txn.ax.len; ++beat) {
    const BeatLanes lanes = beat_lanes(txn.ax, beat);
    const uint64_t base = lanes.addr & ~uint64_t{kBeatBytes - 1};
    const uint32_t strb = txn.wstrb[beat];
    for (int lane = lanes.low; lane <= lanes.high; ++lane) {
      if (!((strb >> lane) & 1)) continue;
      const uint64_t addr = base + lane;
      LineWrite& line = txn.lines[addr >> 6];
      const int offset = static_cast<int>(addr & 63);
      if ((line.mask >> offset) & 1) line.earlier.push_back({offset, line.data[offset]});
      line.mask |= uint64_t{1} << offset;
      line.data[offset] = txn.wdata[beat * kBeatBytes + lane];
    }
  }
}

}  // namespace tb
