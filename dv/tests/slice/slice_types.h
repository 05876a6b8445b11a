// Slice testbench: build constants, struct layouts and packing helpers
#pragma once

#include <verilated.h>

#include <array>
#include <cstdint>
#include <cstring>
#include <string>
#include <type_traits>

namespace slice_tb {

// Build
#ifdef SLICE_TB_SMALL
constexpr int kNumCtx = 8;
constexpr int kNumSlices = 1;
constexpr int kNumLinks = 1;
#else
constexpr int kNumCtx = 16;
constexpr int kNumSlices = 2;
constexpr int kNumLinks = 2;
#endif
constexpr int kSliceSelW = kNumSlices > 1 ? 1 : 0;
// Room bits of the slice-to-link crossbar: queue, fill intake and write
// answer intake, one bit per link each
constexpr uint32_t kLreqRoomAll = (uint32_t(1) << (3 * kNumLinks)) - 1;

constexpr int kLineBytes = 64;
constexpr int kSets = 512;
constexpr int kWays = 8;
constexpr int kMshrs = 128;
constexpr int kPorts = 4;
constexpr int kSlots = 128;
constexpr int kGenMask = 15;
constexpr int kFlipSettle = 6;
constexpr int kInitCycles = 512;
constexpr uint64_t kLineAddrMask = (uint64_t(1) << 42) - 1;
constexpr uint64_t kNever = ~uint64_t(0);

using Line = uint64_t;
using Mask = uint64_t;
struct Bytes {
  std::array<uint8_t, kLineBytes> b{};
  bool operator==(const Bytes& o) const { return b == o.b; }
};

// Encodings from the shared package
enum ReqOp { kLoad = 0, kStore = 1, kAtomic = 2 };
enum Scope { kDev = 0, kSys = 1 };
enum RspStatus { kRspOk = 0, kRspSlverr = 1, kRspDecerr = 2 };
enum LreqKind { kLreqRead = 0, kLreqWrite = 1, kLreqAtomic = 2 };
enum CmplStatus { kCmplOk = 0, kCmplTimeout = 1, kCmplPoison = 2, kCmplLinkErr = 3 };

inline int line_slice(Line line) {
  if (kNumSlices == 1) return 0;
  return int((line ^ (line >> 13) ^ (line >> 23) ^ (line >> 33)) & 1);
}
inline int line_set(Line line) { return int((line >> kSliceSelW) & (kSets - 1)); }
inline int set_group(int set) { return set >> 3; }
// Line of a given set and tag index that hashes to the slice
inline Line make_line(int slice, int set, uint64_t tag) {
  if (kNumSlices == 1) return ((tag << 9) | uint64_t(set)) & kLineAddrMask;
  Line line = ((tag << 10) | (uint64_t(set) << 1)) & kLineAddrMask;
  if (line_slice(line) != slice) line ^= 1;
  return line;
}

inline int popcount(Mask m) { return __builtin_popcountll(m); }
inline bool bit(Mask m, int i) { return (m >> i) & 1; }

// Packed struct layouts, as bit offsets from bit 0 of the packed value
namespace req_f {  // port_slice_req_t, 646 bits
constexpr int kSlot = 0, kPort = 7, kAtomOffset = 9, kAtomWide = 15, kAtomOp = 16, kData = 20,
              kMask = 532, kLine = 596, kCtx = 638, kScope = 642, kOp = 644, kWidth = 646;
}
namespace rsp_f {  // slice_port_rsp_t, 523 bits
constexpr int kData = 0, kStatus = 512, kSlot = 514, kPort = 521, kWidth = 523;
}
namespace lreq_f {  // slice_link_req_t, 650 bits
constexpr int kAtomOffset = 0, kAtomWide = 6, kAtomOp = 7, kMshr = 11, kSlice = 18, kAcct = 19,
              kCtx = 25, kPoison = 29, kData = 30, kMask = 542, kLine = 606, kKind = 648,
              kWidth = 650;
}
namespace fill_f {  // link_slice_rsp_t, 522 bits
constexpr int kData = 0, kStatus = 512, kMshr = 514, kSlice = 521, kWidth = 522;
}
namespace ctl_f {  // scope_slice_t, 40 bits
constexpr int kScrubUrgent = 0, kScrubDue = 1, kGenBump = 2, kEpochShared = 3, kEpoch = 4,
              kPassAll = 20, kPassCtx = 21, kPassStart = 37, kScrubShare = 38, kWidth = 40;
}
namespace inv_f {  // inv_op_t, 127 bits
constexpr int kLimit = 0, kBase = 42, kLine = 84, kBySet = 126, kWidth = 127;
}
namespace inc_f {  // acct_inc_t, 8 bits; acct_t is {shared, ctx, epoch}
constexpr int kFromInv = 0, kFromPass = 1, kAcct = 2, kWidth = 8;
}
namespace stat_f {  // slice_scope_t, 33 bits
constexpr int kInvIdle = 0, kMshrOldestGen = 1, kMshrLive = 5, kScrubGen = 6, kScrubWrap = 10,
              kGen = 11, kSharedClean = 15, kCtxClean = 16, kInitDone = 32, kWidth = 33;
}

// A packed value of up to 672 bits as 32-bit words, bit 0 first
struct Packed {
  std::array<uint32_t, 21> w{};

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
      int pos = lsb + i;
      value |= uint64_t((w[pos >> 5] >> (pos & 31)) & 1) << i;
    }
    return value;
  }
  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; ++i) {
      int pos = lsb + i;
      uint32_t one = uint32_t(1) << (pos & 31);
      if ((value >> i) & 1)
        w[pos >> 5] |= one;
      else
        w[pos >> 5] &= ~one;
    }
  }
  Bytes get_bytes(int lsb) const {
    Bytes out;
    for (int i = 0; i < kLineBytes; ++i) out.b[i] = uint8_t(get(lsb + 8 * i, 8));
    return out;
  }
  void set_bytes(int lsb, const Bytes& bytes) {
    for (int i = 0; i < kLineBytes; ++i) set(lsb + 8 * i, 8, bytes.b[i]);
  }
};

// Copies between Packed and a Verilator port of any width
template <std::size_t N>
inline void to_port(VlWide<N>& port, const Packed& p) {
  for (std::size_t i = 0; i < N; ++i) port[i] = p.w[i];
}
template <std::size_t N>
inline Packed from_port(const VlWide<N>& port) {
  Packed p;
  for (std::size_t i = 0; i < N; ++i) p.w[i] = port[i];
  return p;
}
template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
inline void to_port(T& port, const Packed& p) {
  port = T(uint64_t(p.w[0]) | (uint64_t(p.w[1]) << 32));
}
template <typename T, typename = std::enable_if_t<std::is_integral<T>::value>>
inline Packed from_port(const T& port) {
  Packed p;
  uint64_t value = uint64_t(port);
  p.w[0] = uint32_t(value);
  p.w[1] = uint32_t(value >> 32);
  return p;
}

// Transactions
struct Acct {
  bool shared = false;
  int ctx = 0;
  int epoch = 0;
  int encode() const { return (shared ? 32 : 0) | ((ctx & 15) << 1) | (epoch & 1); }
  static Acct decode(uint64_t v) {
    Acct a;
    a.shared = (v >> 5) & 1;
    a.ctx = int((v >> 1) & 15);
    a.epoch = int(v & 1);
    return a;
  }
  std::string str() const;
};

struct Req {
  ReqOp op = kLoad;
  Scope scope = kDev;
  int ctx = 0;
  Line line = 0;
  Mask mask = 0;
  Bytes data;
  int atom_op = 0;
  int atom_wide = 0;
  int atom_offset = 0;
  int port = 0;
  int slot = 0;
  int tag = -1;             // testbench bookkeeping, not sent
  bool fresh_data = false;  // store data drawn when it is presented
  int requester() const { return port * kSlots + slot; }
  Packed pack() const;
};

struct Rsp {
  int port = 0;
  int slot = 0;
  int status = 0;
  Bytes data;
  int requester() const { return port * kSlots + slot; }
  static Rsp unpack(const Packed& p);
  bool operator==(const Rsp& o) const {
    return port == o.port && slot == o.slot && status == o.status && data == o.data;
  }
};

struct Lreq {
  int kind = 0;
  Line line = 0;
  Mask mask = 0;
  Bytes data;
  bool poison = false;
  int ctx = 0;
  Acct acct;
  int slice = 0;
  int mshr = 0;
  int atom_op = 0;
  static Lreq unpack(const Packed& p);
  Packed raw;
};

struct Fill {
  int slice = 0;
  int mshr = 0;
  int status = 0;
  Bytes data;
  Packed pack() const;
};

struct Ctl {
  bool pass_start = false;
  uint32_t pass_ctx = 0;
  bool pass_all = false;
  uint32_t epoch = 0;
  bool epoch_shared = false;
  bool gen_bump = false;
  bool scrub_due = false;
  bool scrub_urgent = false;
  Packed pack() const;
};

struct InvOp {
  bool by_set = false;
  Line line = 0;
  Line base = 0;
  Line limit = 0;
  Packed pack() const;
  bool covers(Line l) const {
    if (l < base || l > limit) return false;
    if (by_set) return line_set(l) == int(line & (kSets - 1));
    return l == line;
  }
};

struct Inc {
  Acct acct;
  bool from_pass = false;
  bool from_inv = false;
  static Inc unpack(uint64_t v) {
    Inc inc;
    inc.from_inv = v & 1;
    inc.from_pass = (v >> 1) & 1;
    inc.acct = Acct::decode(v >> 2);
    return inc;
  }
};

struct Stat {
  bool init_done = false;
  uint32_t ctx_clean = 0;
  bool shared_clean = false;
  int gen = 0;
  bool scrub_wrap = false;
  int scrub_gen = 0;
  bool mshr_live = false;
  int mshr_oldest_gen = 0;
  bool inv_idle = false;
  static Stat unpack(uint64_t v);
};

std::string hex_line(Line line);
std::string hex_mask(Mask mask);
std::string bytes_diff(const Bytes& expected, const Bytes& seen, Mask mask);

}  // namespace slice_tb
