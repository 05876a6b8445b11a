// Build constants, pin bundles and message structs of the top-level testbench
#pragma once

#include <cstdint>
#include <cstring>
#include <limits>

namespace tb {

// Build
#ifdef BTH_TB_SMALL
constexpr int kPorts = 2;
constexpr int kSlices = 1;
constexpr int kLinks = 1;
constexpr int kContexts = 8;
#else
constexpr int kPorts = 4;
constexpr int kSlices = 2;
constexpr int kLinks = 2;
constexpr int kContexts = 16;
#endif
constexpr int kMaxPorts = 4;
constexpr int kMaxLinks = 2;

// Geometry
constexpr int kLineBytes = 64;
constexpr int kBeatBytes = 32;
constexpr int kSets = 512;
constexpr int kWays = 8;
constexpr int kFramesPerSlice = kSets * kWays;
constexpr int kInitCycles = 512;
// The socket answers an LRST within this many cycles, and the bridge sends
// its first LRST no earlier than this many cycles after reset
constexpr int kLrstAnswerBound = 512;
constexpr int kResetSyncEdges = 2;
constexpr int kEmptyReleaseLimit = 24;
constexpr int kHitLatencyLimit = 8;
constexpr uint64_t kTimeoutReset = 4096;

using Cycle = uint64_t;
constexpr Cycle kNever = std::numeric_limits<Cycle>::max();

// AXI encodings
constexpr int kRespOkay = 0;
constexpr int kRespExokay = 1;
constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;
constexpr int kBurstFixed = 0;
constexpr int kBurstIncr = 1;
constexpr int kBurstWrap = 2;

constexpr int kScopeDevice = 0;
constexpr int kScopeSystem = 1;

enum AtomicOp : int {
  kAtomNone = 0,
  kAtomAdd = 1,
  kAtomSmin = 2,
  kAtomSmax = 3,
  kAtomUmin = 4,
  kAtomUmax = 5,
  kAtomAnd = 6,
  kAtomOr = 7,
  kAtomXor = 8,
  kAtomXchg = 9,
  kAtomCas = 10,
};

inline uint16_t make_user(int ctx, int scope, int atom_op = 0) {
  return static_cast<uint16_t>((ctx & 0xF) | ((scope & 0x3) << 4) | ((atom_op & 0xF) << 6));
}
inline int user_ctx(uint16_t user) { return user & 0xF; }
inline int user_scope(uint16_t user) { return (user >> 4) & 0x3; }
inline int user_atom(uint16_t user) { return (user >> 6) & 0xF; }

// Link messages
enum LinkOp : int {
  kMsgNone = 0,
  kMsgRd = 0x1,
  kMsgWr = 0x2,
  kMsgAtom = 0x3,
  kMsgLrst = 0x4,
  kMsgHrdData = 0x5,
  kMsgHwrAck = 0x6,
  kMsgHerr = 0x7,
  kMsgAck = 0x8,
  kMsgData = 0x9,
  kMsgErr = 0xA,
  kMsgPoison = 0xB,
  kMsgLrstAck = 0xC,
  kMsgHrd = 0xD,
  kMsgHwr = 0xE,
};

const char* link_op_name(int op);

struct LinkMsg {
  int op = 0;
  int tag = 0;
  uint64_t line_addr = 0;
  uint64_t mask = 0;
  uint8_t data[kLineBytes] = {};
  bool poison = false;
  int ctx = 0;
  int atom_op = 0;
  bool atom_wide = false;
  int atom_offset = 0;
};

// link_msg_t bit positions, least significant field first
constexpr int kMsgAtomOffsetLsb = 0;
constexpr int kMsgAtomWideLsb = 6;
constexpr int kMsgAtomOpLsb = 7;
constexpr int kMsgCtxLsb = 11;
constexpr int kMsgPoisonLsb = 15;
constexpr int kMsgDataLsb = 16;
constexpr int kMsgMaskLsb = 528;
constexpr int kMsgLineAddrLsb = 592;
constexpr int kMsgTagLsb = 634;
constexpr int kMsgOpLsb = 642;
constexpr int kMsgBits = 646;

// Scope operations
enum SopCode : int { kSopRel = 0, kSopAcq = 1, kSopRelAcq = 2, kSopInvRange = 3 };

struct ScopeOp {
  int op = 0;
  bool all = false;
  int ctx = 0;
  int scope = 0;
  int tag = 0;
};

enum CmplStatus : int { kStatusOk = 0, kStatusTimeout = 1, kStatusPoison = 2, kStatusLinkErr = 3 };

struct Cmpl {
  int tag = 0;
  int status = 0;
  int lines = 0;
};

inline uint32_t pack_scope_op(const ScopeOp& op) {
  return static_cast<uint32_t>((op.tag & 0xFF) | ((op.scope & 0x3) << 8) | ((op.ctx & 0xF) << 10) |
                               ((op.all ? 1 : 0) << 14) | ((op.op & 0x3) << 15));
}
inline Cmpl unpack_cmpl(uint32_t bits) {
  Cmpl cmpl;
  cmpl.lines = bits & 0xFFFF;
  cmpl.status = (bits >> 16) & 0x3;
  cmpl.tag = (bits >> 18) & 0xFF;
  return cmpl;
}

// Pin bundles, one value per signal of one port or link
struct AxPins {
  bool valid = false;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  int burst = 0;
  int lock = 0;
  int cache = 0;
  int prot = 0;
  int qos = 0;
  int user = 0;
};

struct WPins {
  bool valid = false;
  uint8_t data[kBeatBytes] = {};
  uint32_t strb = 0;
  bool last = false;
};

struct BPins {
  bool valid = false;
  int id = 0;
  int resp = 0;
};

struct RPins {
  bool valid = false;
  int id = 0;
  uint8_t data[kBeatBytes] = {};
  int resp = 0;
  bool last = false;
};

struct GpuPins {
  AxPins aw;
  bool awready = false;
  WPins w;
  bool wready = false;
  BPins b;
  bool bready = false;
  AxPins ar;
  bool arready = false;
  RPins r;
  bool rready = false;
};

struct LinkPins {
  bool rd_valid = false;
  LinkMsg rd;
  bool wr_valid = false;
  LinkMsg wr;
  bool hcmp_valid = false;
  LinkMsg hcmp;
  bool rd_credit = false;
  bool wr_credit = false;
  bool hcmp_credit = false;
  bool cmp_valid = false;
  LinkMsg cmp;
  bool hreq_valid = false;
  LinkMsg hreq;
  bool cmp_credit = false;
  bool hreq_credit = false;
};

struct SopPins {
  bool valid = false;
  ScopeOp op;
  bool ready = false;
  bool cmpl_valid = false;
  Cmpl cmpl;
  bool cmpl_ready = false;
};

struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

// Host-access master, 512-bit AXI4 with 6-bit IDs
constexpr int kGmemBytes = 64;

struct GmemAxPins {
  bool valid = false;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  int burst = 0;
  int lock = 0;
  int cache = 0;
  int prot = 0;
  int qos = 0;
  bool operator==(const GmemAxPins& other) const {
    return valid == other.valid && id == other.id && addr == other.addr && len == other.len && size == other.size &&
           burst == other.burst && lock == other.lock && cache == other.cache && prot == other.prot &&
           qos == other.qos;
  }
};

struct GmemPins {
  // Master outputs
  GmemAxPins aw;
  GmemAxPins ar;
  bool wvalid = false;
  uint8_t wdata[kGmemBytes] = {};
  uint64_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool rready = false;
  // Slave outputs, driven by the GPU-memory model
  bool awready = false;
  bool wready = false;
  bool arready = false;
  bool bvalid = false;
  int bid = 0;
  int bresp = 0;
  bool rvalid = false;
  int rid = 0;
  uint8_t rdata[kGmemBytes] = {};
  int rresp = 0;
  bool rlast = false;
};

struct Pins {
  bool rst_n = false;
  GpuPins gpu[kMaxPorts];
  LinkPins link[kMaxLinks];
  SopPins sop;
  ApbPins apb;
  GmemPins gmem;
  bool irq = false;
};

// Address map of MAP_CTRL and SPLIT, at its reset configuration unless a test
// writes those registers
struct AddressMap {
  bool split = false;
  int interleave_bit = 6;
  uint64_t split_page = 0;
};

inline AddressMap& address_map() {
  static AddressMap map;
  return map;
}

inline int home_link(uint64_t line_addr) {
  if (kLinks == 1) return 0;
  const AddressMap& map = address_map();
  if (map.split) return (line_addr >> 6) >= map.split_page ? 1 : 0;
  return static_cast<int>((line_addr >> map.interleave_bit) & 1);
}

inline int line_slice(uint64_t line_addr) {
  if (kSlices == 1) return 0;
  return static_cast<int>(((line_addr >> 0) ^ (line_addr >> 13) ^ (line_addr >> 23) ^ (line_addr >> 33)) & 1);
}

inline uint32_t line_hash(uint64_t line_addr) {
  return static_cast<uint32_t>((line_addr & 0xFFFFF) ^ ((line_addr >> 20) & 0xFFFFF) ^ ((line_addr >> 40) & 0x3));
}

// Initial home memory, a fixed function of the address
inline uint8_t initial_byte(uint64_t byte_addr) {
  uint64_t x = byte_addr * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  x *= 0xBF58476D1CE4E5B9ull;
  x ^= x >> 32;
  return static_cast<uint8_t>(x);
}

// Far and device-scope atomic arithmetic on a little-endian operand
uint64_t atomic_result(int op, uint64_t old_value, uint64_t operand, uint64_t swap, int bytes);

}  // namespace tb
