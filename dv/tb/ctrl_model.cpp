// Control unit model and register driver
#include "ctrl_model.h"

#include <bitset>
#include <cinttypes>

#include "env.h"

namespace tb {

namespace {

// Serials of commands, apart from those of the scope-operation port
constexpr uint64_t kCommandSerialBase = uint64_t{1} << 40;

const char* op_name(int op) {
  static const char* const names[4] = {"REL", "ACQ", "REL_ACQ", "INV_RANGE"};
  return names[op & 3];
}

}  // namespace

const std::vector<RegSpec>& register_map() {
  static const std::vector<RegSpec> map = {
      {BTH_ID, "ID", RegType::kRo, 0x01FFFFFFu, kPorts == 4 ? BTH_ID_RESET_LARGE : BTH_ID_RESET_SMALL},
      {BTH_STATUS, "STATUS", RegType::kRo, kLinks == 2 ? 0x7F7F0107u : 0x7F7F0103u, BTH_STATUS_RESET},
      {BTH_CMD_OP, "CMD_OP", RegType::kRw, 0xFF010F13u, BTH_CMD_OP_RESET},
      {BTH_CMD_BASE_LO, "CMD_BASE_LO", RegType::kRw, 0xFFFFFFC0u, BTH_CMD_BASE_LO_RESET},
      {BTH_CMD_BASE_HI, "CMD_BASE_HI", RegType::kRw, 0x0000FFFFu, BTH_CMD_BASE_HI_RESET},
      {BTH_CMD_LEN, "CMD_LEN", RegType::kRw, 0xFFFFFFFFu, BTH_CMD_LEN_RESET},
      {BTH_CMD_DOORBELL, "CMD_DOORBELL", RegType::kWo, 0, 0},
      {BTH_CMPL_DATA, "CMPL_DATA", RegType::kPop, 0x83FFFFFFu, BTH_CMPL_DATA_RESET},
      {BTH_HOST_BASE_LO, "HOST_BASE_LO", RegType::kRw, 0xFFFFF000u, BTH_HOST_BASE_LO_RESET},
      {BTH_HOST_BASE_HI, "HOST_BASE_HI", RegType::kRw, 0x0000FFFFu, BTH_HOST_BASE_HI_RESET},
      {BTH_HOST_LIMIT_LO, "HOST_LIMIT_LO", RegType::kRw, 0xFFFFF000u, BTH_HOST_LIMIT_LO_RESET},
      {BTH_HOST_LIMIT_HI, "HOST_LIMIT_HI", RegType::kRw, 0x0000FFFFu, BTH_HOST_LIMIT_HI_RESET},
      {BTH_MAP_CTRL, "MAP_CTRL", RegType::kRw, 0x00001F01u, BTH_MAP_CTRL_RESET},
      {BTH_SPLIT_LO, "SPLIT_LO", RegType::kRw, 0xFFFFF000u, BTH_SPLIT_LO_RESET},
      {BTH_SPLIT_HI, "SPLIT_HI", RegType::kRw, 0x0000FFFFu, BTH_SPLIT_HI_RESET},
      {BTH_TIMEOUT, "TIMEOUT", RegType::kRw, 0x00FFFFFFu, BTH_TIMEOUT_RESET},
      {BTH_SCRUB, "SCRUB", RegType::kRw, 0x3u, BTH_SCRUB_RESET},
      {BTH_ERR_STATUS, "ERR_STATUS", RegType::kW1c, 0x7u, BTH_ERR_STATUS_RESET},
      {BTH_ERR_INFO, "ERR_INFO", RegType::kRo, 0x00030F1Fu, BTH_ERR_INFO_RESET},
      {BTH_ERR_ADDR_LO, "ERR_ADDR_LO", RegType::kRo, 0xFFFFFFC0u, BTH_ERR_ADDR_LO_RESET},
      {BTH_ERR_ADDR_HI, "ERR_ADDR_HI", RegType::kRo, 0x0000FFFFu, BTH_ERR_ADDR_HI_RESET},
      {BTH_POISON_COUNT, "POISON_COUNT", RegType::kRo, 0xFFFFFFFFu, BTH_POISON_COUNT_RESET},
      {BTH_POISON_ADDR_LO, "POISON_ADDR_LO", RegType::kRo, 0xFFFFFFC0u, BTH_POISON_ADDR_LO_RESET},
      {BTH_POISON_ADDR_HI, "POISON_ADDR_HI", RegType::kRo, 0x0000FFFFu, BTH_POISON_ADDR_HI_RESET},
      {BTH_DROP_COUNT, "DROP_COUNT", RegType::kRo, kLinks == 2 ? 0xFFFFFFFFu : 0x0000FFFFu, BTH_DROP_COUNT_RESET},
      {BTH_IRQ_STATUS, "IRQ_STATUS", RegType::kW1c, 0xFu, BTH_IRQ_STATUS_RESET},
      {BTH_IRQ_MASK, "IRQ_MASK", RegType::kRw, 0xFu, BTH_IRQ_MASK_RESET},
  };
  return map;
}

const RegSpec* find_register(uint32_t offset) {
  for (const RegSpec& reg : register_map())
    if (reg.offset == offset) return &reg;
  return nullptr;
}

CtrlModel::CtrlModel(Env& env) : env_(env) {}

// Register accesses
uint32_t CtrlModel::read(uint32_t offset, bool expect_error) {
  last = env_.apb.read(offset);
  if (!env_.run_until([&] { return last->done; }, 100, "an APB read")) return 0;
  if (last->wait_states) env_.error("APB read of %#x took %d wait states", offset, last->wait_states);
  if (last->slverr != expect_error)
    env_.error("APB read of %#x answered %s", offset, last->slverr ? "PSLVERR" : "OKAY, expected PSLVERR");
  const RegSpec* reg = find_register(offset);
  if (reg && !last->slverr && (last->rdata & ~reg->fields))
    env_.error("%s reads %#010x, with bits set outside its fields %#010x", reg->name, last->rdata, reg->fields);
  return last->rdata;
}

bool CtrlModel::write(uint32_t offset, uint32_t data, bool expect_error) {
  last = env_.apb.write(offset, data);
  if (!env_.run_until([&] { return last->done; }, 100, "an APB write")) return false;
  if (last->wait_states) env_.error("APB write of %#x took %d wait states", offset, last->wait_states);
  if (last->slverr != expect_error)
    env_.error("APB write of %#x answered %s", offset, last->slverr ? "PSLVERR" : "OKAY, expected PSLVERR");
  return !last->slverr;
}

void CtrlModel::expect(uint32_t offset, uint32_t mask, uint32_t expected, const char* what) {
  const uint32_t value = read(offset);
  if ((value & mask) != (expected & mask))
    env_.error("%s: register %#x reads %#010x, expected %#010x under mask %#010x", what, offset, value, expected,
               mask);
}

void CtrlModel::set_timeout(uint32_t cycles) {
  write(BTH_TIMEOUT, cycles);
  const uint32_t value = cycles & 0xFFFFFFu;
  env_.model.set_timeout_cycles(value < BTH_TIMEOUT_MIN ? BTH_TIMEOUT_MIN : value);
}

// Commands
uint32_t CtrlModel::context_bits(int ctx, bool all) const {
  if (all || ctx >= kContexts) return (1u << kContexts) - 1;
  return 1u << ctx;
}

void CtrlModel::stage(const CmdPtr& cmd) {
  if (cmd->op.op == kSopInvRange) {
    write(BTH_CMD_BASE_LO, static_cast<uint32_t>(cmd->base) & 0xFFFFFFC0u);
    write(BTH_CMD_BASE_HI, static_cast<uint32_t>(cmd->base >> 32) & 0xFFFFu);
    write(BTH_CMD_LEN, cmd->length);
  }
  write(BTH_CMD_OP, BTH_CMD_OP_WORD(cmd->op.op, cmd->op.all, cmd->op.ctx, cmd->op.scope, cmd->op.tag));
}

CmdPtr CtrlModel::command(int op, int ctx, bool all, int scope, int tag, uint64_t base, uint32_t length) {
  auto cmd = std::make_shared<CmdTxn>();
  cmd->op.op = op;
  cmd->op.ctx = ctx;
  cmd->op.all = all;
  cmd->op.scope = scope;
  cmd->op.tag = tag;
  cmd->base = base;
  cmd->length = length;
  stage(cmd);
  ring(cmd);
  return cmd;
}

bool CtrlModel::ring(const CmdPtr& cmd) {
  static uint64_t serial = kCommandSerialBase;
  const bool accepted = write(BTH_CMD_DOORBELL, 1, cmd->dropped);
  if (!accepted) {
    cmd->dropped = true;
    return false;
  }
  cmd->dropped = false;
  cmd->rung = env_.now;
  cmd->sop.serial = ++serial;
  cmd->sop.op = cmd->op;
  cmd->sop.command = true;
  cmd->sop.queued = env_.now;
  cmd->sop.accepted = env_.now;
  // The specification gives no size for the release queue. We take it to hold
  // eight operations, as the scope engine's own tests keep 40 outstanding.
  cmd->prompt = open_.size() + static_cast<size_t>(env_.sop.open()) < 8;
  const bool system = cmd->op.scope == kScopeSystem;
  if (cmd->op.op == kSopInvRange) {
    const int lines = range_lines(cmd->base >> 6, cmd->length, cmd.get());
    cmd->expected_lines = exact_lines ? lines : -1;
  } else {
    env_.model.sop_accepted(cmd->sop);
    const bool release = system && (cmd->op.op == kSopRel || cmd->op.op == kSopRelAcq);
    const int lines = release ? release_lines(context_bits(cmd->op.ctx, cmd->op.all)) : 0;
    cmd->expected_lines = exact_lines || !release ? lines : -1;
    if (!system) cmd->expected_status = kStatusOk;
  }
  if (env_.model.debug_line != ~uint64_t{0})
    env_.note("debug: command %s ctx %d all %d scope %d tag %#x rung, %d lines expected", op_name(cmd->op.op),
              cmd->op.ctx, cmd->op.all, cmd->op.scope, cmd->op.tag, cmd->expected_lines);
  open_.push_back(cmd);
  return true;
}

bool CtrlModel::pop_one() {
  const uint32_t status = read(BTH_STATUS);
  if (!BTH_STATUS_CMPL_COUNT(status)) return false;
  const uint32_t record = read(BTH_CMPL_DATA);
  if (!(record & BTH_CMPL_VALID)) {
    env_.error("STATUS counts %u completion records, and CMPL_DATA read %#010x", BTH_STATUS_CMPL_COUNT(status),
               record);
    return false;
  }
  record_popped(record);
  return true;
}

bool CtrlModel::complete(const CmdPtr& cmd, Cycle limit) {
  if (cmd->dropped) return false;
  const Cycle start = env_.now;
  while (!cmd->done && !cmd->abandoned) {
    if (env_.now - start > limit) {
      env_.error("%s tag %#x rung at %" PRIu64 ": no completion record within %" PRIu64 " cycles",
                 op_name(cmd->op.op), cmd->op.tag, cmd->rung, limit);
      return false;
    }
    if (!pop_one()) env_.run(16);
  }
  return cmd->done;
}

bool CtrlModel::drain(Cycle limit) {
  const Cycle start = env_.now;
  while (!open_.empty()) {
    if (env_.now - start > limit) {
      env_.error("%zu commands still without a completion record after %" PRIu64 " cycles", open_.size(), limit);
      return false;
    }
    if (!pop_one()) env_.run(16);
  }
  return true;
}

void CtrlModel::record_popped(uint32_t record) {
  const int tag = static_cast<int>(BTH_CMPL_TAG(record));
  const int status = static_cast<int>(BTH_CMPL_STATUS(record));
  const int lines = static_cast<int>(BTH_CMPL_LINES(record));
  popped_tags.push_back(static_cast<uint32_t>(tag));
  if (record & ~0x83FFFFFFu) env_.error("completion record %#010x sets bits outside its fields", record);
  CmdPtr cmd;
  for (auto item = open_.begin(); item != open_.end(); ++item)
    if ((*item)->op.tag == tag) {
      cmd = *item;
      open_.erase(item);
      break;
    }
  if (!cmd) {
    env_.error("completion record %#010x: no open command has tag %#x", record, tag);
    return;
  }

  if (env_.model.debug_line != ~uint64_t{0}) env_.note("debug: record %#010x popped", record);
  cmd->record = record;
  cmd->done = true;
  cmd->sop.cmpl.tag = tag;
  cmd->sop.cmpl.status = status;
  cmd->sop.cmpl.lines = lines;
  cmd->sop.completed = env_.now;
  cmd->sop.done = true;
  if (cmd->expected_status >= 0 && status != cmd->expected_status)
    env_.error("%s ctx %d tag %#x: status %d, expected %d", op_name(cmd->op.op), cmd->op.ctx, tag, status,
               cmd->expected_status);
  if (cmd->expected_lines >= 0 && lines != cmd->expected_lines)
    env_.error("%s ctx %d%s tag %#x: lines %d, the model counts %d", op_name(cmd->op.op), cmd->op.ctx,
               cmd->op.all ? " (all)" : "", tag, lines, cmd->expected_lines);
  if (cmd->op.op == kSopInvRange) {
    check_range(*cmd);
    env_.model.range_completed(cmd->sop, cmd->prompt);
  } else {
    env_.model.sop_completed(cmd->sop);
  }
}

// Every dirty byte of the range is at home once the command completes ok
void CtrlModel::check_range(CmdTxn& cmd) {
  if (BTH_CMPL_STATUS(cmd.record) != kStatusOk) return;
  for (const auto& entry : cmd.range_bytes) {
    const uint64_t line = entry.first;
    const int link = home_link(line);
    for (int offset = 0; offset < kLineBytes; ++offset) {
      const int expected = entry.second[static_cast<size_t>(offset)];
      if (expected < 0) continue;
      const uint8_t held = env_.home[static_cast<size_t>(link)]->read_byte(line * kLineBytes + offset);
      if (held != expected) {
        env_.error("INV_RANGE tag %#x: home byte %#" PRIx64 " holds %02x, the GPU left %02x dirty", cmd.op.tag,
                   line * kLineBytes + offset, held, expected);
        break;
      }
    }
  }
}

// Dirty lines
TxnPtr CtrlModel::store(int port, uint64_t addr, const std::vector<uint8_t>& bytes, int ctx, int scope) {
  TxnPtr txn = env_.store(port, addr, bytes, ctx, scope);
  txn->on_done = [this](AxiTxn& done) {
    if (done.bresp != kRespOkay) return;
    for (const auto& entry : done.lines) {
      if (!entry.second.mask) continue;
      if (done.scope() == kScopeSystem) {
        auto found = dirty_.find(entry.first);
        if (found == dirty_.end()) continue;
        found->second.mask &= ~entry.second.mask;
        if (!found->second.mask) dirty_.erase(found);
        continue;
      }
      DirtyLine& line = dirty_[entry.first];
      line.mask |= entry.second.mask;
      line.contexts |= 1u << done.ctx();
      for (int offset = 0; offset < kLineBytes; ++offset)
        if ((entry.second.mask >> offset) & 1) line.data[offset] = entry.second.data[offset];
    }
  };
  return txn;
}

int CtrlModel::release_lines(uint32_t contexts) {
  int count = 0;
  for (auto item = dirty_.begin(); item != dirty_.end();) {
    const bool shared = std::bitset<32>(item->second.contexts).count() > 1;
    if (shared || (item->second.contexts & contexts)) {
      ++count;
      item = dirty_.erase(item);
    } else {
      ++item;
    }
  }
  return count;
}

int CtrlModel::range_lines(uint64_t first_line, uint64_t count, CmdTxn* cmd) {
  int lines = 0;
  for (auto item = dirty_.lower_bound(first_line); item != dirty_.end() && item->first < first_line + count;) {
    ++lines;
    if (cmd) {
      std::vector<int> owed(kLineBytes, -1);
      for (int offset = 0; offset < kLineBytes; ++offset)
        if ((item->second.mask >> offset) & 1) owed[static_cast<size_t>(offset)] = item->second.data[offset];
      cmd->range_bytes.push_back({item->first, owed});
    }
    item = dirty_.erase(item);
  }
  return lines;
}

// Agent hooks
void CtrlModel::monitor(const Pins& pins) {
  // PREADY is low through reset and until the third clock edge after it ends
  if (check_pready && env_.reset_settled()) {
    const bool ready_due = !env_.in_reset() && env_.now >= env_.reset_released + 3;
    if (pins.apb.pready != ready_due)
      env_.error("bth_apb_pready is %d %" PRIu64 " cycles after reset %s", pins.apb.pready,
                 env_.in_reset() ? env_.now - env_.reset_asserted : env_.now - env_.reset_released,
                 env_.in_reset() ? "was asserted" : "ended");
  }
  if (env_.in_reset()) return;
  const bool quiet = open_.empty() && env_.sop.idle();
  for (int link = 0; link < kLinks; ++link) {
    const LinkPins& pinset = pins.link[link];
    if (!pinset.wr_valid || pinset.wr.op != kMsgWr) continue;
    ++writes_seen;
    if (!quiet) continue;
    // A writeback with no operation open is a victim: its line is clean now
    auto found = dirty_.find(pinset.wr.line_addr);
    if (found != dirty_.end() && (pinset.wr.mask & found->second.mask) == found->second.mask) dirty_.erase(found);
  }
}

void CtrlModel::bridge_reset() {
  for (const CmdPtr& cmd : open_) cmd->abandoned = true;
  open_.clear();
  dirty_.clear();
  env_.model.set_timeout_cycles(BTH_TIMEOUT_RESET);
  env_.model.host_first_page = 0;
  env_.model.host_last_page = (uint64_t{1} << 36) - 1;
  address_map() = AddressMap();
}

void CtrlModel::set_address_map(bool split, int interleave_bit, uint64_t split_page) {
  write(BTH_SPLIT_LO, static_cast<uint32_t>(split_page << 12));
  write(BTH_SPLIT_HI, static_cast<uint32_t>(split_page >> 20) & 0xFFFFu);
  write(BTH_MAP_CTRL, (split ? BTH_MAP_CTRL_SPLIT : 0) | BTH_MAP_CTRL_ILV_BIT(interleave_bit));
  AddressMap& map = address_map();
  map.split = split;
  map.interleave_bit = interleave_bit;
  map.split_page = split_page;
}

void CtrlModel::set_host_window(uint64_t first_page, uint64_t last_page) {
  write(BTH_HOST_BASE_LO, static_cast<uint32_t>(first_page << 12));
  write(BTH_HOST_BASE_HI, static_cast<uint32_t>(first_page >> 20) & 0xFFFFu);
  write(BTH_HOST_LIMIT_LO, static_cast<uint32_t>(last_page << 12));
  write(BTH_HOST_LIMIT_HI, static_cast<uint32_t>(last_page >> 20) & 0xFFFFu);
  env_.model.host_first_page = first_page;
  env_.model.host_last_page = last_page;
}

}  // namespace tb
