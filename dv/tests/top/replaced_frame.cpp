// Store misses that replace a frame whose flush the running release pass has read
#include <cinttypes>
#include <map>
#include <tuple>

#include "helpers.h"

namespace tb {

namespace {

constexpr int kGroups = 8;  // per slice
constexpr int kSetsPerGroup = 8;
constexpr int kPassCtx = 1;
constexpr int kOtherCtx = 2;
constexpr int kNewWay = 8;  // first way index past the owner's lines

// Way `way` of set `set` of group `group` in a slice. Groups are eight
// consecutive sets, and the ways differ above line bit 14 and below bit 23,
// so they keep their set and slice.
uint64_t frame_line(int slice, int group, int set, int way) {
  uint64_t line = 0x800000 + static_cast<uint64_t>(group * kSetsPerGroup + set) * kSlices;
  if (line_slice(line) != slice) line ^= 1;
  return line + (static_cast<uint64_t>(way) << 15);
}

struct Place {
  int slice;
  int group;
  int set;
  int seed;  // of the bytes stored
};

}  // namespace

// Every frame of kGroups groups per slice holds a dirty line of the pass
// context. Once a write of a group reaches its home, the scan has read that
// group, and one store miss then goes to each set of the group: to a new
// line of the pass context in even sets, of another context in odd sets.
// Each such store takes a dirty frame of the pass as its victim, and with
// the pass writing one line per cycle many of them meet a frame whose flush
// is read but not yet issued.
//
// A line that was dirty for the pass context when the scan read its group
// reaches home exactly once while the pass runs, by the pass's flush or as
// an eviction, with its stored bytes. The pass counts it only if its frame
// still held it when the flush came, and a line stored after the scan read
// its group is not written by the pass (the interface specification,
// Releases and acquires). With no other allocation in these sets, the new
// lines stay dirty until the next release of their own context, which
// writes and counts exactly them.
TOP_TEST(top_replaced_frame_flush, 200000) {
  env.start();
  std::map<uint64_t, Place> owned;
  std::map<uint64_t, Place> fresh;
  std::map<uint64_t, TxnPtr> fresh_store;
  std::vector<TxnPtr> stores;
  for (int slice = 0; slice < kSlices; ++slice)
    for (int group = 0; group < kGroups; ++group)
      for (int set = 0; set < kSetsPerGroup; ++set)
        for (int way = 0; way < kWays; ++way) {
          const uint64_t line = frame_line(slice, group, set, way);
          const int seed = static_cast<int>(owned.size());
          owned[line] = {slice, group, set, seed};
          stores.push_back(env.store(seed % kPorts, line * kLineBytes, pattern(64, seed), kPassCtx));
        }
  env.wait_all(stores, 50000);

  // Touch the first half of each set's ways, so that the replacement turns
  // to lines whose flush comes later in the set
  std::vector<TxnPtr> loads;
  for (const auto& entry : owned)
    if (((entry.first >> 15) & 0xFF) < kWays / 2)
      loads.push_back(env.load(static_cast<int>(loads.size()) % kPorts, entry.first * kLineBytes, 64, kPassCtx));
  env.wait_all(loads, 50000);
  env.wait_idle();
  env.run(200);

  // Home arrivals of every line, and the store misses a group's first write sets off
  std::map<uint64_t, std::vector<Cycle>> writes;
  std::vector<std::pair<int, int>> due;  // slice and group
  std::map<std::pair<int, int>, bool> started;
  for (auto& agent : env.home)
    agent->arrival_hook = [&](const LinkMsg& msg) {
      if (msg.op != kMsgWr) return;
      writes[msg.line_addr].push_back(env.now);
      const auto found = owned.find(msg.line_addr);
      if (found == owned.end()) return;
      const std::pair<int, int> group{found->second.slice, found->second.group};
      if (started[group]) return;
      started[group] = true;
      due.push_back(group);
    };
  std::vector<TxnPtr> misses;
  int pass_lines = 0;
  int other_lines = 0;
  env.per_cycle.push_back([&] {
    for (const auto& group : due)
      for (int set = 0; set < kSetsPerGroup; ++set) {
        const uint64_t line = frame_line(group.first, group.second, set, kNewWay);
        const int ctx = set % 2 ? kOtherCtx : kPassCtx;
        (ctx == kPassCtx ? pass_lines : other_lines) += 1;
        const int seed = 1000 + static_cast<int>(misses.size());
        fresh[line] = {group.first, group.second, set, seed};
        misses.push_back(env.store(static_cast<int>(misses.size()) % kPorts, line * kLineBytes, pattern(64, seed), ctx));
        fresh_store[line] = misses.back();
      }
    due.clear();
  });

  SopPtr pass = env.release(kPassCtx);
  env.wait(pass, 40000);
  expect_status(env, pass, kStatusOk, "the release whose frames were replaced");
  env.wait_all(misses, 20000);
  const Cycle pass_end = pass->done ? pass->completed : env.now;
  int started_groups = 0;
  for (const auto& entry : started) started_groups += entry.second;
  if (started_groups != kSlices * kGroups)
    env.error("store misses went to %d of the %d groups", started_groups, kSlices * kGroups);

  // Line count. A pass's flush and an eviction of a line the scan read look
  // alike on the link, so the count is a range at the ports. Only a set whose
  // store miss was accepted before the completion, and one of whose owned
  // lines reached home at or after that acceptance, can have evicted such a
  // line, and at most one, because each set gets one store miss.
  using SetKey = std::tuple<int, int, int>;
  std::map<SetKey, Cycle> last_owned_write;
  for (const auto& entry : owned) {
    const auto found = writes.find(entry.first);
    if (found == writes.end()) continue;
    const SetKey key{entry.second.slice, entry.second.group, entry.second.set};
    for (Cycle time : found->second)
      if (time <= pass_end && (!last_owned_write.count(key) || time > last_owned_write[key]))
        last_owned_write[key] = time;
  }
  int replaceable = 0;
  for (const auto& entry : fresh) {
    const Cycle accepted = fresh_store[entry.first]->accepted;
    const auto found = last_owned_write.find({entry.second.slice, entry.second.group, entry.second.set});
    if (accepted != kNever && accepted <= pass_end && found != last_owned_write.end() && found->second >= accepted)
      ++replaceable;
  }
  const int owned_lines = static_cast<int>(owned.size());
  if (pass->done) {
    env.note("the release counted %d lines of %d owned, and %d of %zu store misses could have evicted one",
             pass->cmpl.lines, owned_lines, replaceable, misses.size());
    if (pass->cmpl.lines > owned_lines || pass->cmpl.lines < owned_lines - replaceable)
      env.error("the release reported %d lines, outside %d to %d (%d owned lines, %d of them open to an eviction)",
                pass->cmpl.lines, owned_lines - replaceable, owned_lines, owned_lines, replaceable);
  }

  // No new line while the pass runs
  int written_early[2] = {0, 0};
  for (const auto& entry : fresh) {
    const auto found = writes.find(entry.first);
    if (found == writes.end()) continue;
    for (Cycle time : found->second)
      if (time <= pass_end) ++written_early[entry.second.set % 2];
  }
  env.note("%zu store misses went to sets of owned frames, and the pass wrote %d new lines of its context and %d of "
           "the other",
           misses.size(), written_early[0], written_early[1]);
  if (written_early[0])
    env.error("the release of ctx %d wrote %d lines of its context that were stored after the scan read their group",
              kPassCtx, written_early[0]);
  if (written_early[1])
    env.error("the release of ctx %d wrote %d lines of ctx %d", kPassCtx, written_early[1], kOtherCtx);

  // The new lines stay dirty until the release of their own context
  env.wait_idle();
  env.run(300);
  SopPtr own = env.release(kPassCtx);
  env.wait(own, 20000);
  expect_status(env, own, kStatusOk, "the release of the new lines of the pass context");
  if (own->done && own->cmpl.lines != pass_lines)
    env.error("the second release of ctx %d reported %d lines, and %d new lines of the context were dirty", kPassCtx,
              own->cmpl.lines, pass_lines);
  SopPtr other = env.release(kOtherCtx);
  env.wait(other, 20000);
  expect_status(env, other, kStatusOk, "the release of the other context");
  if (other->done && other->cmpl.lines != other_lines)
    env.error("the release of ctx %d reported %d lines, and %d of its lines were dirty", kOtherCtx, other->cmpl.lines,
              other_lines);

  // Socket images of the new lines, each written once
  int wrong = 0;
  for (const auto& entry : fresh) {
    const auto found = writes.find(entry.first);
    const size_t count = found == writes.end() ? 0 : found->second.size();
    if (count != 1 && ++wrong <= 4) env.error("new line %#" PRIx64 " reached its home %zu times", entry.first, count);
    const std::vector<uint8_t> bytes = pattern(64, entry.second.seed);
    const auto& home = env.home[static_cast<size_t>(home_link(entry.first))];
    for (int offset = 0; offset < kLineBytes; ++offset)
      if (home->read_byte(entry.first * kLineBytes + static_cast<uint64_t>(offset)) != bytes[static_cast<size_t>(offset)]) {
        if (++wrong <= 4) env.error("home byte %d of new line %#" PRIx64 " is not the stored one", offset, entry.first);
        break;
      }
  }
  full_flush(env);

  // Every owned line reached home once, by the completion, with its bytes
  int astray = 0;
  for (const auto& entry : owned) {
    const auto found = writes.find(entry.first);
    const size_t count = found == writes.end() ? 0 : found->second.size();
    if (count != 1) {
      if (++astray <= 4) env.error("owned line %#" PRIx64 " reached its home %zu times", entry.first, count);
      continue;
    }
    if (found->second.front() > pass_end && ++astray <= 4)
      env.error("owned line %#" PRIx64 " reached its home at %" PRIu64 ", after the release completed at %" PRIu64,
                entry.first, found->second.front(), pass_end);
    const std::vector<uint8_t> bytes = pattern(64, entry.second.seed);
    const auto& home = env.home[static_cast<size_t>(home_link(entry.first))];
    for (int offset = 0; offset < kLineBytes; ++offset) {
      const uint64_t addr = entry.first * kLineBytes + static_cast<uint64_t>(offset);
      if (home->read_byte(addr) != bytes[static_cast<size_t>(offset)]) {
        if (++astray <= 4)
          env.error("home byte %d of owned line %#" PRIx64 " is not the stored one", offset, entry.first);
        break;
      }
    }
  }
}

}  // namespace tb
