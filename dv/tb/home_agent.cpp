// Home agent of one CPU socket
#include "home_agent.h"

#include <algorithm>
#include <cinttypes>
#include <cstring>

#include "env.h"

namespace tb {

namespace {

enum Channel { kChannelRd = 0, kChannelWr = 1, kChannelHcmp = 2 };

uint64_t read_le(const uint8_t* bytes, int count) {
  uint64_t value = 0;
  for (int i = count - 1; i >= 0; --i) value = (value << 8) | bytes[i];
  return value;
}

void write_le(uint8_t* bytes, int count, uint64_t value) {
  for (int i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
}

}  // namespace

const char* link_op_name(int op) {
  static const char* const names[16] = {"none", "RD",  "WR",     "ATOM",     "LRST", "HRD_DATA", "HWR_ACK", "HERR",
                                        "ACK",  "DATA", "ERR", "POISON", "LRST_ACK", "HRD", "HWR", "op15"};
  return names[op & 15];
}

HomeAgent::HomeAgent(Env& env, int link) : env_(env), link_(link) {}

uint8_t* HomeAgent::image_line(uint64_t line) {
  auto found = image_.find(line);
  if (found != image_.end()) return found->second.data();
  std::vector<uint8_t>& bytes = image_[line];
  bytes.resize(kLineBytes);
  for (int offset = 0; offset < kLineBytes; ++offset) bytes[offset] = initial_byte(line * kLineBytes + offset);
  return bytes.data();
}

const uint8_t* HomeAgent::line_data(uint64_t line) { return image_line(line); }

uint8_t HomeAgent::read_byte(uint64_t byte_addr) const {
  auto found = image_.find(byte_addr >> 6);
  if (found == image_.end()) return initial_byte(byte_addr);
  return found->second[byte_addr & 63];
}

void HomeAgent::cpu_write(uint64_t line, uint64_t mask, const uint8_t* data) {
  uint8_t* bytes = image_line(line);
  for (int offset = 0; offset < kLineBytes; ++offset)
    if ((mask >> offset) & 1) bytes[offset] = data[offset];
  // A CPU write of the whole line repairs a poisoned line
  if (mask == ~uint64_t{0}) poisoned_.erase(line);
  env_.model.home_changed(link_, line, mask, data, HomeSource::kCpu);
}

void HomeAgent::send_spurious(int op, int tag) {
  LinkMsg msg;
  msg.op = op;
  msg.tag = tag;
  spurious_.push_back(msg);
}

void HomeAgent::bridge_reset() {
  awaiting_lrst_ = true;
  stale_pending_ = config.stale_ack && lrst_seen_;
  stale_due_ = env_.now + kInitCycles / 4;
}

void HomeAgent::drive(Pins& pins) {
  LinkPins& link = pins.link[link_];
  Random& rng = env_.rng;
  const Cycle now = env_.now;

  // Freed buffer slots go back as credits, one per cycle and class
  for (int channel = 0; channel < 3; ++channel)
    credit_out_[channel] = credit_backlog_[channel] > 0 &&
                           rng.chance(channel == kChannelHcmp ? config.hcmp_credit_pct : config.credit_pct);
  link.rd_credit = credit_out_[kChannelRd];
  link.wr_credit = credit_out_[kChannelWr];
  link.hcmp_credit = credit_out_[kChannelHcmp];

  // One answer per cycle while the home holds a completion credit
  cmp_out_ = false;
  cmp_kind_ = kCmpNone;
  if (stale_pending_ && now >= stale_due_ && !env_.in_reset()) {
    // LRST_ACK takes no completion credit
    cmp_msg_ = LinkMsg();
    cmp_msg_.op = kMsgLrstAck;
    cmp_msg_.data[0] = static_cast<uint8_t>(config.rd_credits);
    cmp_msg_.data[1] = static_cast<uint8_t>(config.wr_credits);
    cmp_msg_.data[2] = static_cast<uint8_t>(config.hcmp_credits);
    cmp_kind_ = kCmpStaleAck;
  } else if (lrst_pending_) {
    // LRST_ACK takes no completion credit either
    if (now >= lrst_ack_due_) {
      cmp_msg_ = LinkMsg();
      cmp_msg_.op = kMsgLrstAck;
      cmp_msg_.data[0] = static_cast<uint8_t>(config.rd_credits);
      cmp_msg_.data[1] = static_cast<uint8_t>(config.wr_credits);
      cmp_msg_.data[2] = static_cast<uint8_t>(config.hcmp_credits);
      cmp_kind_ = kCmpLrstAck;
    }
  } else if (cmp_credits_ > 0) {
    if (!spurious_.empty()) {
      cmp_msg_ = spurious_.front();
      cmp_kind_ = kCmpSpurious;
    } else {
      int pick = -1;
      int due_count = 0;
      for (size_t index = 0; index < answers_.size(); ++index) {
        const Answer& answer = answers_[index];
        if (answer.due > now) continue;
        ++due_count;
        if (config.answer_random_order) {
          if (rng.below(static_cast<uint64_t>(due_count)) == 0) pick = static_cast<int>(index);
        } else if (pick < 0 || answer.due < answers_[pick].due ||
                   (answer.due == answers_[pick].due && answer.order < answers_[pick].order)) {
          pick = static_cast<int>(index);
        }
      }
      if (pick >= 0) {
        cmp_msg_ = answers_[pick].msg;
        cmp_order_ = answers_[pick].order;
        cmp_kind_ = kCmpAnswer;
      }
    }
  }
  cmp_out_ = cmp_kind_ != kCmpNone;
  link.cmp_valid = cmp_out_;
  if (cmp_out_) {
    link.cmp = cmp_msg_;
  } else {
    link.cmp.op = static_cast<int>(rng.below(16));
    link.cmp.tag = static_cast<int>(rng.below(256));
  }
  link.hreq_valid = false;
}

void HomeAgent::answer_sent(const Answer& answer) {
  const Cycle now = env_.now;
  ++activity.data;
  if (awaiting_lrst_) {
    ++drops_sent;
    if (!env_.logic_in_reset()) ++drops_counted;
  }
  const int tag = answer.msg.tag;
  open_.erase(tag);
  if (answer_hook) answer_hook(answer.msg);
  if (answer.request_op == kMsgWr) env_.model.write_answered(link_, tag);
  if (answer.msg.op == kMsgErr || answer.msg.op == kMsgPoison) {
    Fault fault;
    fault.link = link_;
    fault.op = answer.request_op;
    fault.line = answer.msg.line_addr;
    fault.ctx = answer.request_ctx;
    fault.kind = answer.msg.op == kMsgErr ? FaultKind::kErr : FaultKind::kPoison;
    fault.arrived = answer.arrived;
    fault.answered = now;
    fault.operand = answer.request_operand;
    env_.model.fault(fault);
  }
}

void HomeAgent::monitor(const Pins& pins) {
  const LinkPins& link = pins.link[link_];
  const Cycle now = env_.now;

  // Answer out
  if (cmp_out_ && cmp_kind_ == kCmpStaleAck) {
    stale_pending_ = false;
    ++stale_acks_sent;
    if (!env_.logic_in_reset()) ++drops_counted;
  } else if (cmp_out_ && cmp_kind_ == kCmpLrstAck && awaiting_lrst_) {
    // The bridge was reset after this LRST, so the acknowledgement is stale
    lrst_pending_ = false;
    ++cut_acks_sent;
    if (!env_.logic_in_reset()) ++drops_counted;
  } else if (cmp_out_) {
    if (cmp_kind_ != kCmpLrstAck) --cmp_credits_;
    if (cmp_kind_ == kCmpLrstAck) {
      lrst_ack_sent = now;
      lrst_pending_ = false;
      up_ = true;
      bridge_credits_[kChannelRd] = config.rd_credits;
      bridge_credits_[kChannelWr] = config.wr_credits;
      bridge_credits_[kChannelHcmp] = config.hcmp_credits;
    } else if (cmp_kind_ == kCmpSpurious) {
      spurious_.erase(spurious_.begin());
    } else {
      for (size_t index = 0; index < answers_.size(); ++index) {
        if (answers_[index].order != cmp_order_) continue;
        Answer answer = answers_[index];
        answers_.erase(answers_.begin() + static_cast<long>(index));
        answer_sent(answer);
        break;
      }
    }
  }
  for (int channel = 0; channel < 3; ++channel) {
    if (!credit_out_[channel]) continue;
    --credit_backlog_[channel];
    ++bridge_credits_[channel];
  }

  if (env_.in_reset()) {
    if (!env_.reset_settled()) return;
    if (link.rd_valid || link.wr_valid || link.hcmp_valid || link.cmp_credit || link.hreq_credit)
      env_.error("link %d: output active in reset", link_);
    return;
  }

  // Credits the bridge returns. Completions dropped before LRST_ACK return
  // none, and the bridge holds no grant before its LRST.
  if (link.cmp_credit && awaiting_lrst_ && !env_.logic_in_reset())
    env_.error("link %d: completion credit returned before the bridge's LRST", link_);
  if (link.cmp_credit && !awaiting_lrst_) {
    if (++cmp_credits_ > cmp_grant_)
      env_.error("link %d: bridge returned more completion credits than the %d it granted", link_, cmp_grant_);
  }

  if (link.rd_valid) arrive(link.rd, kChannelRd);
  if (link.wr_valid) arrive(link.wr, kChannelWr);
  if (link.hcmp_valid) {
    if (!hcmp_hook) {
      env_.error("link %d: %s on hcmp with no host request made", link_, link_op_name(link.hcmp.op));
    } else if (!up_ || awaiting_lrst_) {
      env_.error("link %d: %s on hcmp before the link reset handshake finished", link_, link_op_name(link.hcmp.op));
    } else {
      if (bridge_credits_[kChannelHcmp] <= 0)
        env_.error("link %d: %s tag %#x on hcmp without a credit", link_, link_op_name(link.hcmp.op), link.hcmp.tag);
      else
        --bridge_credits_[kChannelHcmp];
      ++credit_backlog_[kChannelHcmp];
      hcmp_hook(link.hcmp);
    }
  }
}

void HomeAgent::arrive(const LinkMsg& msg, int channel) {
  const Cycle now = env_.now;
  Random& rng = env_.rng;

  // Link reset
  if (msg.op == kMsgLrst) {
    if (channel != kChannelRd) env_.error("link %d: LRST on the wr channel", link_);
    if (!awaiting_lrst_) env_.error("link %d: LRST without a reset of the bridge", link_);
    if (now < env_.reset_released + kInitCycles)
      env_.error("link %d: LRST %" PRIu64 " cycles after reset, before the 512-cycle initialisation", link_,
                 now - env_.reset_released);
    if (now < env_.reset_released + kLrstAnswerBound)
      env_.error("link %d: LRST %" PRIu64 " cycles after reset, inside the %d-cycle answer bound", link_,
                 now - env_.reset_released, kLrstAnswerBound);
    if (msg.data[2] != 0 || msg.data[3] != 0) env_.error("link %d: LRST with data[31:16] not zero", link_);
    // The socket's side of the rule: every LRST is answered within the bound
    if (config.lrst_ack_delay > kLrstAnswerBound)
      env_.error("link %d: home model set to answer LRST after %d cycles, past the answer bound", link_,
                 config.lrst_ack_delay);
    lrst_seen_ = true;
    cmp_grant_ = msg.data[0];
    if (cmp_grant_ == 0) env_.error("link %d: LRST grants no completion credit", link_);
    cmp_credits_ = cmp_grant_;
    answers_.clear();
    open_.clear();
    spurious_.clear();
    for (int index = 0; index < 3; ++index) {
      bridge_credits_[index] = 0;
      credit_backlog_[index] = 0;
    }
    up_ = false;
    awaiting_lrst_ = false;
    lrst_pending_ = true;
    lrst_ack_due_ = now + static_cast<Cycle>(config.lrst_ack_delay);
    return;
  }

  const bool right_channel = (channel == kChannelRd && msg.op == kMsgRd) ||
                             (channel == kChannelWr && (msg.op == kMsgWr || msg.op == kMsgAtom));
  if (!right_channel) {
    env_.error("link %d: %s on the %s channel", link_, link_op_name(msg.op), channel == kChannelRd ? "rd" : "wr");
    return;
  }
  if (!up_ || awaiting_lrst_) {
    env_.error("link %d: %s tag %d before the link reset handshake finished", link_, link_op_name(msg.op), msg.tag);
    return;
  }
  if (bridge_credits_[channel] <= 0)
    env_.error("link %d: %s tag %d sent without a credit", link_, link_op_name(msg.op), msg.tag);
  else
    --bridge_credits_[channel];
  ++credit_backlog_[channel];

  // Request checks
  if (home_link(msg.line_addr) != link_)
    env_.error("link %d: %s for line %#" PRIx64 ", whose home is link %d", link_, link_op_name(msg.op),
               msg.line_addr, home_link(msg.line_addr));
  const bool write_class = msg.op != kMsgRd;
  if (((msg.tag >> 7) & 1) != (write_class ? 1 : 0))
    env_.error("link %d: %s with tag %#x of the wrong class", link_, link_op_name(msg.op), msg.tag);
  if (open_.count(msg.tag))
    env_.error("link %d: %s reuses tag %#x while its %s is unanswered", link_, link_op_name(msg.op), msg.tag,
               link_op_name(open_[msg.tag].msg.op));
  for (const auto& entry : open_) {
    const Open& other = entry.second;
    if (other.msg.line_addr != msg.line_addr) continue;
    // A write beside a read is reported once per link and then counted, so
    // that the run goes on to show other faults
    const bool read_beside_write = other.msg.op == kMsgRd && write_class;
    if (read_beside_write) {
      if (!config.no_read_beside_write || reads_beside_writes++ > 0) continue;
    }
    if (other.msg.op != kMsgRd || write_class)
      env_.error("link %d: %s tag %#x to line %#" PRIx64 " while %s tag %#x to it is unanswered", link_,
                 link_op_name(msg.op), msg.tag, msg.line_addr, link_op_name(other.msg.op), entry.first);
  }
  if (msg.op == kMsgWr && msg.mask == 0) env_.error("link %d: WR tag %#x with an empty mask", link_, msg.tag);
  if (msg.ctx >= kContexts) env_.error("link %d: %s with context %d", link_, link_op_name(msg.op), msg.ctx);
  if (msg.op == kMsgRd) {
    ++activity.rd;
    activity.first_rd = std::min(activity.first_rd, now);
    activity.last_rd = now;
    if (record_times) activity.rd_times.push_back(now);
  } else {
    ++activity.wr;
    activity.first_wr = std::min(activity.first_wr, now);
    activity.last_wr = now;
    if (msg.op == kMsgWr) {
      ++activity.masked_writes;
      activity.first_masked_write = std::min(activity.first_masked_write, now);
      activity.last_masked_write = now;
    }
  }
  if (arrival_hook) arrival_hook(msg);
  if (msg.line_addr == env_.model.debug_line)
    env_.note("debug: link %d %s tag %#x arrives", link_, link_op_name(msg.op), msg.tag);

  // Plan the answer
  AnswerPlan plan;
  if (msg.op == kMsgRd) {
    if (rng.permille(config.rd_err_permille))
      plan.kind = AnswerPlan::kErr;
    else if (rng.permille(config.rd_poison_permille))
      plan.kind = AnswerPlan::kPoison;
    else if (rng.permille(config.rd_lost_permille))
      plan.kind = AnswerPlan::kLost;
  } else if (msg.op == kMsgWr) {
    if (rng.permille(config.wr_err_permille))
      plan.kind = AnswerPlan::kErr;
    else if (rng.permille(config.wr_poison_permille))
      plan.kind = AnswerPlan::kPoison;
    else if (rng.permille(config.wr_lost_permille))
      plan.kind = AnswerPlan::kLost;
  } else if (rng.permille(config.atom_err_permille)) {
    plan.kind = AnswerPlan::kErr;
  }
  if (plan.kind == AnswerPlan::kErr) plan.apply = rng.chance(config.err_apply_pct);
  if (config.jitter > 0) plan.extra_delay = static_cast<int>(rng.below(static_cast<uint64_t>(config.jitter) + 1));
  if (plan_hook) plan_hook(msg, plan);
  if (msg.line_addr == env_.model.debug_line)
    env_.note("debug: link %d %s tag %#x answer plan %d, extra delay %d", link_, link_op_name(msg.op), msg.tag,
              static_cast<int>(plan.kind), plan.extra_delay);

  Answer answer;
  answer.due = now + static_cast<Cycle>(config.latency + plan.extra_delay);
  answer.order = ++answer_order_;
  answer.request_op = msg.op;
  answer.request_ctx = msg.ctx;
  const int operand_bytes = msg.atom_wide ? 8 : 4;
  answer.request_operand = msg.op == kMsgAtom && msg.atom_offset + operand_bytes <= kLineBytes
                               ? read_le(msg.data + msg.atom_offset, operand_bytes)
                               : 0;
  answer.arrived = now;
  answer.msg.tag = msg.tag;
  answer.msg.line_addr = msg.line_addr;
  uint8_t* bytes = image_line(msg.line_addr);
  const bool was_poisoned = poisoned_.count(msg.line_addr) != 0;
  const Cycle delay = answer.due - now;
  const bool late = delay >= env_.model.timeout_cycles();

  if (msg.op == kMsgRd) {
    answer.msg.op = kMsgData;
    answer.msg.mask = ~uint64_t{0};
    std::memcpy(answer.msg.data, bytes, kLineBytes);
    if (was_poisoned && plan.kind == AnswerPlan::kNormal) plan.kind = AnswerPlan::kPoison;
    if (plan.kind == AnswerPlan::kPoison) answer.msg.op = kMsgPoison;
  } else if (msg.op == kMsgWr) {
    const bool applied = (plan.kind != AnswerPlan::kErr && plan.kind != AnswerPlan::kLost) || plan.apply;
    if (applied) {
      for (int offset = 0; offset < kLineBytes; ++offset)
        if ((msg.mask >> offset) & 1) bytes[offset] = msg.data[offset];
      env_.model.home_changed(link_, msg.line_addr, msg.mask, msg.data, HomeSource::kBridge);
      if (msg.poison) poisoned_.insert(msg.line_addr);
    }
    if (was_poisoned && plan.kind == AnswerPlan::kNormal) plan.kind = AnswerPlan::kPoison;
    const bool timely = plan.kind != AnswerPlan::kLost && !late;
    env_.model.write_arrived(link_, msg, applied, timely);
    answer.msg.op = plan.kind == AnswerPlan::kErr      ? kMsgErr
                    : plan.kind == AnswerPlan::kPoison ? kMsgPoison
                                                       : kMsgAck;
  } else {
    const int bytes_count = msg.atom_wide ? 8 : 4;
    const int offset = msg.atom_offset;
    const int span = (msg.atom_op == kAtomCas ? 2 : 1) * bytes_count;
    answer.msg.op = kMsgData;
    const uint64_t carried = (span >= 64 ? ~uint64_t{0} : ((uint64_t{1} << span) - 1)) << (offset % kLineBytes);
    if (offset + span > kLineBytes || offset % bytes_count || msg.atom_op == kAtomNone || msg.atom_op > kAtomCas) {
      env_.error("link %d: ATOM op %d with offset %d for a %d-byte operand", link_, msg.atom_op, offset, bytes_count);
      answer.msg.op = kMsgErr;
    } else if (msg.mask != carried) {
      env_.error("link %d: ATOM op %d at offset %d with mask %016" PRIx64 ", expected %016" PRIx64
                 " over the bytes it carries",
                 link_, msg.atom_op, offset, msg.mask, carried);
      answer.msg.op = kMsgErr;
    } else if (plan.kind == AnswerPlan::kErr) {
      answer.msg.op = kMsgErr;
    } else {
      if (plan.kind != AnswerPlan::kLost) plan.kind = AnswerPlan::kNormal;
      const uint64_t old_value = read_le(bytes + offset, bytes_count);
      const uint64_t operand = read_le(msg.data + offset, bytes_count);
      const uint64_t swap = read_le(msg.data + offset + bytes_count, bytes_count);
      const uint64_t result = atomic_result(msg.atom_op, old_value, operand, swap, bytes_count);
      uint8_t changed[kLineBytes] = {};
      write_le(changed + offset, bytes_count, result);
      const uint64_t mask = ((bytes_count >= 8) ? 0xFFull : 0xFull) << offset;
      env_.model.atom_applied(link_, msg, old_value);
      write_le(bytes + offset, bytes_count, result);
      env_.model.home_changed(link_, msg.line_addr, mask, changed, HomeSource::kAtomic);
      answer.msg.mask = mask;
      write_le(answer.msg.data + offset, bytes_count, old_value);
    }
  }

  Open open;
  open.msg = msg;
  open.arrived = now;
  open.answered = false;
  open_[msg.tag] = open;

  if (plan.kind == AnswerPlan::kLost || late) {
    Fault fault;
    fault.link = link_;
    fault.op = msg.op;
    fault.line = msg.line_addr;
    fault.ctx = msg.ctx;
    fault.kind = plan.kind == AnswerPlan::kLost ? FaultKind::kLost : FaultKind::kLate;
    fault.arrived = now;
    fault.answered = plan.kind == AnswerPlan::kLost ? kNever : answer.due;
    fault.operand = answer.request_operand;
    env_.model.fault(fault);
  }
  if (plan.kind != AnswerPlan::kLost) answers_.push_back(answer);
}

}  // namespace tb
