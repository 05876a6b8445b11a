// CPU host-access agent of one link
#include "host_agent.h"

#include <cinttypes>
#include <cstring>

#include "env.h"

namespace tb {

namespace {
constexpr int kHostTags = 256;
constexpr int kHreqGrant = 32;
}

HostAgent::HostAgent(Env& env, int link) : env_(env), link_(link) {}

HostReqPtr HostAgent::read(uint64_t line) {
  auto req = std::make_shared<HostReq>();
  req->serial = env_.new_serial();
  req->link = link_;
  req->line = line;
  req->queued = env_.now;
  queue_.push_back(req);
  return req;
}

HostReqPtr HostAgent::write(uint64_t line, uint64_t mask, const uint8_t* data) {
  auto req = std::make_shared<HostReq>();
  req->serial = env_.new_serial();
  req->link = link_;
  req->write = true;
  req->line = line;
  req->mask = mask;
  for (int offset = 0; offset < kLineBytes; ++offset)
    if ((mask >> offset) & 1) req->data[offset] = data[offset];
  req->queued = env_.now;
  queue_.push_back(req);
  return req;
}

void HostAgent::junk(int op) {
  auto req = std::make_shared<HostReq>();
  req->serial = env_.new_serial();
  req->link = link_;
  req->junk_op = op;
  req->line = env_.rng.next() & 0xFFFFF;
  req->queued = env_.now;
  queue_.push_back(req);
}

HostReqPtr HostAgent::random_request() {
  Random& rng = env_.rng;
  const size_t index = rng.below(config.lines.size());
  if (rng.chance(config.read_pct)) return read(config.lines[index]);
  uint64_t mask = rng.chance(config.full_mask_pct) ? ~uint64_t{0} : rng.next() & rng.next();

  // The reference model tells writes of the two links apart by their line
  // and bytes. Empty writes carry no bytes, so each link keeps to its own lines.
  if (rng.chance(config.empty_mask_pct) && index % kLinks == static_cast<size_t>(link_)) mask = 0;
  uint8_t data[kLineBytes];
  for (uint8_t& byte : data) byte = rng.byte();
  return write(config.lines[index], mask, data);
}

int HostAgent::free_tag() {
  if (static_cast<int>(open_.size()) >= kHostTags) return -1;
  int tag = static_cast<int>(env_.rng.below(kHostTags));
  while (open_.count(tag)) tag = (tag + 1) % kHostTags;
  return tag;
}

void HostAgent::drive(Pins& pins) {
  LinkPins& link = pins.link[link_];
  sending_.reset();
  if (config.issue_pct && !config.lines.empty() && queue_.size() < 2 && env_.rng.chance(config.issue_pct) &&
      !env_.in_reset())
    random_request();

  // One request per cycle while a credit is held, from the cycle after the
  // socket's LRST_ACK, although the credits come with the bridge's LRST
  if (!env_.in_reset() && env_.home[link_]->up() && credits_ > 0 && !queue_.empty() &&
      static_cast<int>(open_.size()) < config.max_open) {
    const int tag = free_tag();
    if (tag >= 0) {
      sending_ = queue_.front();
      sending_->tag = tag;
    }
  }
  link.hreq_valid = static_cast<bool>(sending_);
  link.hreq = LinkMsg();
  if (sending_) {
    link.hreq.op = sending_->junk_op ? sending_->junk_op : sending_->write ? kMsgHwr : kMsgHrd;
    link.hreq.tag = sending_->tag;
    link.hreq.line_addr = sending_->line;
    if (sending_->write) {
      link.hreq.mask = sending_->mask;
      std::memcpy(link.hreq.data, sending_->data, kLineBytes);
    }
  } else {
    link.hreq.op = static_cast<int>(env_.rng.below(16));
    link.hreq.tag = static_cast<int>(env_.rng.below(256));
    link.hreq.line_addr = env_.rng.next() & ((uint64_t{1} << 42) - 1);
  }
}

void HostAgent::monitor(const Pins& pins) {
  const LinkPins& link = pins.link[link_];
  if (env_.in_reset()) return;

  // Grant in the bridge's LRST, and credits returned one per cycle
  if (link.rd_valid && link.rd.op == kMsgLrst) {
    granted_ = link.rd.data[1];
    if (granted_ != kHreqGrant)
      env_.error("link %d: LRST grants %d hreq credits, the link buffers %d host requests", link_, granted_,
                 kHreqGrant);
    credits_ = granted_;
    granted_seen_ = true;
  }
  if (link.hreq_credit) {
    if (!granted_seen_)
      env_.error("link %d: hreq credit returned before the bridge sent LRST", link_);
    else if (credits_ >= granted_)
      env_.error("link %d: bridge returned more hreq credits than the %d it granted", link_, granted_);
    ++credits_;
  }

  if (sending_) {
    queue_.pop_front();
    --credits_;
    sending_->sent = env_.now;
    if (sending_->junk_op) {
      sending_->done = true;
      sending_.reset();
      return;
    }
    open_[sending_->tag] = sending_;
    if (sending_->write)
      ++writes_sent;
    else
      ++reads_sent;
    env_.host_model.request_sent(sending_);
    sending_.reset();
  }
}

void HostAgent::answer(const LinkMsg& msg) {
  auto found = open_.find(msg.tag);
  if (found == open_.end()) {
    env_.error("link %d: %s tag %#x with no host request of that tag outstanding", link_, link_op_name(msg.op),
               msg.tag);
    return;
  }
  HostReqPtr req = found->second;
  open_.erase(found);
  req->answered = env_.now;
  req->answer_op = msg.op;
  req->done = true;
  ++answers;
  if (msg.op == kMsgHerr) ++errors_answered;
  env_.host_model.answered(req, msg);
}

// Requests in flight are lost with the bridge, and new credits come with LRST.
// Queued requests wait for them.
void HostAgent::bridge_reset() {
  for (auto& entry : open_) entry.second->abandoned = true;
  open_.clear();
  sending_.reset();
  granted_seen_ = false;
  granted_ = 0;
  credits_ = 0;
}

}  // namespace tb
