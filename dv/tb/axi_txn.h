// One AXI4 transaction of a GPU port, as issued and as answered
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "types.h"

namespace tb {

struct StoreRec;

struct ReadBeat {
  Cycle time = 0;
  int resp = 0;
  bool last = false;
  uint8_t data[kBeatBytes] = {};
};

// Bytes a request writes in one line, after strobes are gathered
struct LineWrite {
  uint64_t mask = 0;
  uint8_t data[kLineBytes] = {};
  std::vector<std::pair<int, uint8_t>> earlier;  // bytes a later beat of a FIXED burst overwrote
};

struct AxiTxn {
  uint64_t serial = 0;
  bool write = false;
  int port = 0;
  AxPins ax;
  std::vector<uint8_t> wdata;   // 32 bytes per beat
  std::vector<uint32_t> wstrb;  // one strobe word per beat

  Cycle queued = kNever;
  Cycle accepted = kNever;
  Cycle wlast_time = kNever;
  Cycle done_time = kNever;
  int w_sent = 0;
  std::vector<ReadBeat> beats;
  int bresp = -1;
  bool done = false;
  bool abandoned = false;  // cut off by a reset

  // Derived at creation
  std::map<uint64_t, LineWrite> lines;  // writes only
  std::vector<std::shared_ptr<StoreRec>> stores;
  uint64_t atom_old = 0;
  bool atom_old_seen = false;

  std::function<void(AxiTxn&)> on_done;

  int ctx() const { return user_ctx(static_cast<uint16_t>(ax.user)); }
  int scope() const { return user_scope(static_cast<uint16_t>(ax.user)); }
  int atom_op() const { return user_atom(static_cast<uint16_t>(ax.user)); }
  bool is_atomic() const { return write && atom_op() != 0; }
  int beats_total() const { return ax.len + 1; }
};

using TxnPtr = std::shared_ptr<AxiTxn>;

// Byte lanes and address of one beat, by the AXI4 burst rules
struct BeatLanes {
  uint64_t addr = 0;  // address of the lowest lane used
  int low = 0;
  int high = 0;
};
BeatLanes beat_lanes(const AxPins& ax, int beat);

// Gathers strobed write data into per-line masks, later beats last
void gather_lines(AxiTxn& txn);

}  // namespace tb
