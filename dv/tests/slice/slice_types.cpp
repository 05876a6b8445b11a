// Slice testbench: packing and printing of the slice's structs
#include "tests/slice/slice_types.h"

#include <cstdio>

namespace slice_tb {

std::string Acct::str() const {
  char text[48];
  if (shared)
    std::snprintf(text, sizeof text, "shared epoch %d", epoch);
  else
    std::snprintf(text, sizeof text, "ctx %d epoch %d", ctx, epoch);
  return text;
}

Packed Req::pack() const {
  Packed p;
  p.set(req_f::kSlot, 7, uint64_t(slot));
  p.set(req_f::kPort, 2, uint64_t(port));
  p.set(req_f::kAtomOffset, 6, uint64_t(atom_offset));
  p.set(req_f::kAtomWide, 1, uint64_t(atom_wide));
  p.set(req_f::kAtomOp, 4, uint64_t(atom_op));
  p.set_bytes(req_f::kData, data);
  p.set(req_f::kMask, 64, mask);
  p.set(req_f::kLine, 42, line);
  p.set(req_f::kCtx, 4, uint64_t(ctx));
  p.set(req_f::kScope, 2, uint64_t(scope));
  p.set(req_f::kOp, 2, uint64_t(op));
  return p;
}

Rsp Rsp::unpack(const Packed& p) {
  Rsp r;
  r.data = p.get_bytes(rsp_f::kData);
  r.status = int(p.get(rsp_f::kStatus, 2));
  r.slot = int(p.get(rsp_f::kSlot, 7));
  r.port = int(p.get(rsp_f::kPort, 2));
  return r;
}

Lreq Lreq::unpack(const Packed& p) {
  Lreq l;
  l.raw = p;
  l.atom_op = int(p.get(lreq_f::kAtomOp, 4));
  l.mshr = int(p.get(lreq_f::kMshr, 7));
  l.slice = int(p.get(lreq_f::kSlice, 1));
  l.acct = Acct::decode(p.get(lreq_f::kAcct, 6));
  l.ctx = int(p.get(lreq_f::kCtx, 4));
  l.poison = p.get(lreq_f::kPoison, 1);
  l.data = p.get_bytes(lreq_f::kData);
  l.mask = p.get(lreq_f::kMask, 64);
  l.line = p.get(lreq_f::kLine, 42);
  l.kind = int(p.get(lreq_f::kKind, 2));
  return l;
}

Packed Fill::pack() const {
  Packed p;
  p.set_bytes(fill_f::kData, data);
  p.set(fill_f::kStatus, 2, uint64_t(status));
  p.set(fill_f::kMshr, 7, uint64_t(mshr));
  p.set(fill_f::kSlice, 1, uint64_t(slice));
  return p;
}

Packed Ctl::pack() const {
  Packed p;
  p.set(ctl_f::kScrubUrgent, 1, scrub_urgent);
  p.set(ctl_f::kScrubDue, 1, scrub_due);
  p.set(ctl_f::kGenBump, 1, gen_bump);
  p.set(ctl_f::kEpochShared, 1, epoch_shared);
  p.set(ctl_f::kEpoch, 16, epoch);
  p.set(ctl_f::kPassAll, 1, pass_all);
  p.set(ctl_f::kPassCtx, 16, pass_ctx);
  p.set(ctl_f::kPassStart, 1, pass_start);
  return p;
}

Packed InvOp::pack() const {
  Packed p;
  p.set(inv_f::kLimit, 42, limit);
  p.set(inv_f::kBase, 42, base);
  p.set(inv_f::kLine, 42, line);
  p.set(inv_f::kBySet, 1, by_set);
  return p;
}

Stat Stat::unpack(uint64_t v) {
  Packed p = from_port(v);
  Stat s;
  s.inv_idle = p.get(stat_f::kInvIdle, 1);
  s.mshr_oldest_gen = int(p.get(stat_f::kMshrOldestGen, 4));
  s.mshr_live = p.get(stat_f::kMshrLive, 1);
  s.scrub_gen = int(p.get(stat_f::kScrubGen, 4));
  s.scrub_wrap = p.get(stat_f::kScrubWrap, 1);
  s.gen = int(p.get(stat_f::kGen, 4));
  s.shared_clean = p.get(stat_f::kSharedClean, 1);
  s.ctx_clean = uint32_t(p.get(stat_f::kCtxClean, 16));
  s.init_done = p.get(stat_f::kInitDone, 1);
  return s;
}

std::string hex_line(Line line) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%011llx", (unsigned long long)line);
  return text;
}

std::string hex_mask(Mask mask) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", (unsigned long long)mask);
  return text;
}

// First few differing bytes, as "byte i: expected xx seen yy"
std::string bytes_diff(const Bytes& expected, const Bytes& seen, Mask mask) {
  std::string out;
  int shown = 0;
  for (int i = 0; i < kLineBytes && shown < 4; ++i) {
    if (!bit(mask, i) || expected.b[i] == seen.b[i]) continue;
    char text[48];
    std::snprintf(text, sizeof text, "%sbyte %d: expected %02x seen %02x", shown ? ", " : "", i,
                  expected.b[i], seen.b[i]);
    out += text;
    ++shown;
  }
  return out.empty() ? "no byte differs" : out;
}

}  // namespace slice_tb
