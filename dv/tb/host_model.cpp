// Host-access reference model
#include "host_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstring>

#include "env.h"

namespace tb {

HostModel::HostModel(Env& env) : env_(env) {}

// Writes that reached the master stay in memory. Requests not yet there are lost.
void HostModel::bridge_reset() {
  for (auto& pending : pending_writes_) pending.clear();
  last_write_.clear();
  for (auto& entry : lines_) entry.second.reads_waiting.clear();
}

void HostModel::request_sent(const HostReqPtr& req) {
  if (req->write) {
    pending_writes_[req->link].push_back(req);
    last_write_[{req->link, req->line}] = req;
    return;
  }
  lines_[req->line].reads_waiting.push_back(req);

  // Writes of the same link that came earlier, and writes of any link already acknowledged
  auto same_link = last_write_.find({req->link, req->line});
  if (same_link != last_write_.end()) {
    req->must_see.push_back(same_link->second);
    if (!same_link->second->b_seen) ++reads_behind_writes;
  }
  auto acked = last_acked_.find(req->line);
  if (acked != last_acked_.end()) req->must_see.push_back(acked->second);
}

// The AR of a read comes after the B of every write the read must see. With
// several reads of the line waiting, the oldest one that may go is taken.
void HostModel::mem_read_issued(uint64_t line) {
  Line& rec = lines_[line];
  if (rec.reads_waiting.empty()) {
    env_.error("gmem: AR for line %#" PRIx64 " with no host read of it waiting", line);
    return;
  }
  for (auto it = rec.reads_waiting.begin(); it != rec.reads_waiting.end(); ++it) {
    bool ready = true;
    for (const HostReqPtr& write : (*it)->must_see)
      if (!write->b_seen) ready = false;
    if (!ready) continue;
    rec.reads_waiting.erase(it);
    return;
  }
  const HostReqPtr& read = rec.reads_waiting.front();
  for (const HostReqPtr& write : read->must_see)
    if (!write->b_seen)
      env_.error("gmem: AR for line %#" PRIx64 " before the B of the earlier HWR tag %#x of link %d", line,
                 write->tag, write->link);
  rec.reads_waiting.pop_front();
}

// An ARID comes back only after the answer of its previous read has left.
// Answers are known by line only, so every read of a line whose ID came back
// must own a different answer of that line, between its R and the reuse. We
// check that such an assignment exists, taking reads by reuse time and giving
// each the earliest free answer it may own.
void HostModel::read_id_reused(int id, uint64_t line, Cycle r_time) {
  std::vector<std::pair<Cycle, Cycle>>& reads = reused_reads_[line];
  std::vector<Cycle>& answers = read_answers_[line];
  reads.push_back({r_time, env_.now});
  if (reads.size() > 256) {
    reads.erase(reads.begin(), reads.begin() + 128);
    Cycle first = kNever;
    for (const auto& read : reads) first = std::min(first, read.first);
    answers.erase(answers.begin(), std::lower_bound(answers.begin(), answers.end(), first));
  }
  std::vector<bool> taken(answers.size(), false);
  for (const auto& read : reads) {
    bool owned = false;
    for (size_t index = std::lower_bound(answers.begin(), answers.end(), read.first) - answers.begin();
         index < answers.size() && answers[index] <= read.second; ++index)
      if (!taken[index]) {
        taken[index] = true;
        owned = true;
        break;
      }
    if (!owned) {
      env_.error("gmem: ARID %d reused before the answer of its read of line %#" PRIx64 " (R at cycle %" PRIu64
                 ") left on hcmp",
                 id, line, r_time);
      reads.pop_back();
      return;
    }
  }
}

void HostModel::check_fields(const HostReq& req, const LinkMsg& msg) {
  LinkMsg expected;
  expected.op = msg.op;
  expected.tag = msg.tag;
  if (msg.op == kMsgHrdData) {
    expected.mask = ~uint64_t{0};
    std::memcpy(expected.data, msg.data, kLineBytes);
  } else if (msg.op == kMsgHerr) {
    expected.data[0] = static_cast<uint8_t>(req.write ? req.b_resp : env_.gmem.answer_for(req.line));
  }
  const bool same = expected.line_addr == msg.line_addr && expected.mask == msg.mask &&
                    std::memcmp(expected.data, msg.data, kLineBytes) == 0 && expected.poison == msg.poison &&
                    expected.ctx == msg.ctx && expected.atom_op == msg.atom_op &&
                    expected.atom_wide == msg.atom_wide && expected.atom_offset == msg.atom_offset;
  if (!same)
    env_.error("link %d: %s tag %#x fields: line %#" PRIx64 " mask %#" PRIx64
               " data[0] %#x ctx %d poison %d, expected line 0 mask %#" PRIx64 " data[0] %#x and the rest zero",
               req.link, link_op_name(msg.op), msg.tag, msg.line_addr, msg.mask, msg.data[0], msg.ctx,
               msg.poison ? 1 : 0, expected.mask, expected.data[0]);
}

// A write on the master must be the oldest unsent host write of some link
uint64_t HostModel::mem_write_issued(uint64_t line, uint64_t strb, const uint8_t* data) {
  std::deque<HostReqPtr>* match = nullptr;
  for (auto& pending : pending_writes_) {
    if (pending.empty()) continue;
    const HostReqPtr& head = pending.front();
    if (head->line != line || head->mask != strb) continue;
    bool same = true;
    for (int offset = 0; offset < kLineBytes && same; ++offset)
      if (((strb >> offset) & 1) && head->data[offset] != data[offset]) same = false;
    if (!same) continue;
    if (match) ++ambiguous_writes;
    if (!match) match = &pending;
  }
  if (match) {
    std::deque<HostReqPtr>& pending = *match;
    HostReqPtr req = pending.front();
    pending.pop_front();
    Line& rec = lines_[line];
    req->version = static_cast<int>(rec.versions.size());
    rec.versions.push_back(req);
    issued_[req->serial] = req;
    return req->serial;
  }
  std::string heads;
  for (int link = 0; link < kLinks; ++link) {
    char text[128];
    if (pending_writes_[link].empty())
      std::snprintf(text, sizeof text, " link %d none;", link);
    else
      std::snprintf(text, sizeof text, " link %d line %#" PRIx64 " mask %#" PRIx64 ";", link,
                    pending_writes_[link].front()->line, pending_writes_[link].front()->mask);
    heads += text;
  }
  env_.error("gmem: write to line %#" PRIx64 " strobes %#" PRIx64
             " is not the oldest waiting host write of any link (oldest:%s)",
             line, strb, heads.c_str());
  return 0;
}

void HostModel::mem_write_answered(uint64_t ref, int resp) {
  auto found = issued_.find(ref);
  if (found == issued_.end()) return;
  found->second->b_seen = true;
  found->second->b_resp = resp;
  found->second->b_time = env_.now;
  issued_.erase(found);
}

void HostModel::expected_line(uint64_t line, size_t versions, uint8_t* bytes) const {
  for (int offset = 0; offset < kLineBytes; ++offset) bytes[offset] = gmem_initial_byte(line * kLineBytes + offset);
  auto found = lines_.find(line);
  if (found == lines_.end() || answer_failed(env_.gmem.answer_for(line))) return;
  for (size_t index = 0; index < versions && index < found->second.versions.size(); ++index) {
    const HostReq& write = *found->second.versions[index];
    for (int offset = 0; offset < kLineBytes; ++offset)
      if ((write.mask >> offset) & 1) bytes[offset] = write.data[offset];
  }
}

void HostModel::answered(const HostReqPtr& ptr, const LinkMsg& msg) {
  HostReq& req = *ptr;
  const char* what = req.write ? "HWR" : "HRD";
  const bool bad_line = answer_failed(env_.gmem.answer_for(req.line));
  check_fields(req, msg);

  if (req.write) {
    if (msg.op != kMsgHwrAck && msg.op != kMsgHerr) {
      env_.error("link %d: %s answers HWR tag %#x", req.link, link_op_name(msg.op), req.tag);
      return;
    }
    if (!req.b_seen) {
      env_.error("link %d: %s for HWR tag %#x line %#" PRIx64 " before %s", req.link, link_op_name(msg.op), req.tag,
                 req.line, req.version < 0 ? "its write reached the master" : "its B");
      return;
    }
    const int expected = answer_failed(req.b_resp) ? kMsgHerr : kMsgHwrAck;
    if (msg.op != expected)
      env_.error("link %d: %s for HWR tag %#x whose B was %d", req.link, link_op_name(msg.op), req.tag, req.b_resp);
    if (msg.op == kMsgHwrAck) {
      HostReqPtr& acked = last_acked_[req.line];
      if (!acked || acked->version < req.version) acked = ptr;
    }
    ++writes_checked;
    if (msg.op == kMsgHerr) ++errors_checked;
    return;
  }

  if (msg.op != kMsgHrdData && msg.op != kMsgHerr) {
    env_.error("link %d: %s answers HRD tag %#x", req.link, link_op_name(msg.op), req.tag);
    return;
  }
  read_answers_[req.line].push_back(env_.now);
  if (bad_line != (msg.op == kMsgHerr)) {
    env_.error("link %d: %s for %s tag %#x of line %#" PRIx64 ", whose memory answers %d", req.link,
               link_op_name(msg.op), what, req.tag, req.line, env_.gmem.answer_for(req.line));
    return;
  }
  if (bad_line) {
    ++errors_checked;
    return;
  }

  // The data must be the line after some prefix of its writes on the master,
  // from the newest write the read may not pass up to every write sent so far
  size_t low = 0;
  for (const HostReqPtr& write : req.must_see) {
    if (write->version < 0) {
      env_.error("link %d: HRD_DATA tag %#x for line %#" PRIx64
                 " before the earlier HWR tag %#x of link %d reached the master",
                 req.link, req.tag, req.line, write->tag, write->link);
      return;
    }
    low = std::max(low, static_cast<size_t>(write->version) + 1);
  }
  const Line& rec = lines_[req.line];
  const size_t high = rec.versions.size();
  uint8_t bytes[kLineBytes];
  expected_line(req.line, low, bytes);
  for (size_t version = low;; ++version) {
    if (std::memcmp(bytes, msg.data, kLineBytes) == 0) {
      ++reads_checked;
      if (version < high) ++older_reads;
      return;
    }
    if (version >= high) break;
    const HostReq& write = *rec.versions[version];
    for (int offset = 0; offset < kLineBytes; ++offset)
      if ((write.mask >> offset) & 1) bytes[offset] = write.data[offset];
  }
  int offset = 0;
  while (offset < kLineBytes && bytes[offset] == msg.data[offset]) ++offset;
  env_.error("link %d: HRD_DATA tag %#x for line %#" PRIx64
             " matches no memory state from write %zu to %zu (byte %d is %#x, newest %#x)",
             req.link, req.tag, req.line, low, high, offset, msg.data[offset], bytes[offset]);
}

void HostModel::check_end() {
  for (int link = 0; link < kLinks; ++link) {
    if (!pending_writes_[link].empty())
      env_.error("link %d: %zu host writes never reached the master, the first to line %#" PRIx64, link,
                 pending_writes_[link].size(), pending_writes_[link].front()->line);
    if (!env_.host[link]->idle()) env_.error("link %d: %d host requests unanswered", link, env_.host[link]->open());
  }
  for (const auto& entry : lines_)
    if (!entry.second.reads_waiting.empty())
      env_.error("line %#" PRIx64 ": %zu host reads never reached the master", entry.first,
                 entry.second.reads_waiting.size());

  // Memory image, every line either side wrote
  std::vector<uint64_t> lines;
  for (const auto& entry : lines_) lines.push_back(entry.first);
  for (const auto& entry : env_.gmem.image())
    if (!lines_.count(entry.first)) lines.push_back(entry.first);
  for (uint64_t line : lines) {
    uint8_t bytes[kLineBytes];
    auto found = lines_.find(line);
    expected_line(line, found == lines_.end() ? 0 : found->second.versions.size(), bytes);
    for (int offset = 0; offset < kLineBytes; ++offset) {
      const uint8_t seen = env_.gmem.byte_at(line, offset);
      if (seen != bytes[offset]) {
        env_.error("gmem: line %#" PRIx64 " byte %d holds %#x, expected %#x", line, offset, seen, bytes[offset]);
        break;
      }
    }
    ++lines_compared;
  }
  if (ambiguous_writes)
    env_.note("%" PRIu64 " writes on the master matched the oldest write of both links, and the first was taken",
              ambiguous_writes);
  env_.note("host access: %" PRIu64 " reads and %" PRIu64 " writes checked, %" PRIu64 " HERR, %" PRIu64
            " reads sent behind an unfinished write of their line, %" PRIu64
            " reads saw a write older than the newest on the master, %" PRIu64 " lines of memory compared",
            reads_checked, writes_checked, errors_checked, reads_behind_writes, older_reads, lines_compared);
}

}  // namespace tb
