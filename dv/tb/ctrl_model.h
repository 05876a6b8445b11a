// Control unit: register map, command and completion queues, as software sees them
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../../sw/bth_regs.h"
#include "agent.h"
#include "apb_master.h"
#include "axi_txn.h"
#include "scope_port.h"

namespace tb {

enum class RegType { kRo, kRw, kWo, kW1c, kPop };

struct RegSpec {
  uint32_t offset;
  const char* name;
  RegType type;
  uint32_t fields;  // every other bit reads 0
  uint32_t reset;
};

// The register table of the interface specification, Registers
const std::vector<RegSpec>& register_map();
const RegSpec* find_register(uint32_t offset);

// One command of the command queue, from doorbell to popped record
struct CmdTxn {
  ScopeOp op;
  uint64_t base = 0;  // INV_RANGE, byte address
  uint32_t length = 0;  // INV_RANGE, lines
  Cycle rung = kNever;
  bool dropped = false;
  bool done = false;
  bool abandoned = false;
  bool prompt = false;  // few operations open at the doorbell, so it left the queue at once
  int expected_lines = -1;
  int expected_status = -1;  // -1 leaves the status to the release rules
  uint32_t record = 0;
  std::vector<std::pair<uint64_t, std::vector<int>>> range_bytes;  // INV_RANGE: dirty bytes owed home, -1 where clean
  SopTxn sop;  // release and acquire bookkeeping of the reference model
};
using CmdPtr = std::shared_ptr<CmdTxn>;

// Dirty lines of the cache as the GPU's stores left them. Lines counts of
// releases and range invalidations follow from it.
struct DirtyLine {
  uint64_t mask = 0;
  uint8_t data[kLineBytes] = {};
  uint32_t contexts = 0;  // bit per context that stored
};

class CtrlModel : public Agent {
 public:
  explicit CtrlModel(Env& env);

  void drive(Pins&) override {}
  void monitor(const Pins& pins) override;
  void bridge_reset() override;

  // Register accesses as a driver makes them, one at a time
  uint32_t read(uint32_t offset, bool expect_error = false);
  bool write(uint32_t offset, uint32_t data, bool expect_error = false);
  void expect(uint32_t offset, uint32_t mask, uint32_t expected, const char* what);
  ApbPtr last;

  // Commands
  CmdPtr command(int op, int ctx, bool all, int scope, int tag, uint64_t base = 0, uint32_t length = 0);
  bool ring(const CmdPtr& cmd);  // doorbell only, CMD_* already staged
  void stage(const CmdPtr& cmd);
  bool pop_one();                // pops a record if one is queued
  bool complete(const CmdPtr& cmd, Cycle limit = 50000);
  bool drain(Cycle limit = 100000);
  int open_commands() const { return static_cast<int>(open_.size()); }
  std::vector<uint32_t> popped_tags;

  // Configuration the model follows
  void set_timeout(uint32_t cycles);
  // Only while the bridge is quiet, as the specification's Configuration asks
  void set_host_window(uint64_t first_page, uint64_t last_page);
  void set_address_map(bool split, int interleave_bit, uint64_t split_page);

  // Stores whose dirty bytes the model follows
  TxnPtr store(int port, uint64_t addr, const std::vector<uint8_t>& bytes, int ctx, int scope = kScopeDevice);
  int release_lines(uint32_t contexts);  // lines a release of these contexts writes, and forgets them
  int range_lines(uint64_t first_line, uint64_t count, CmdTxn* cmd);
  bool is_dirty(uint64_t line) const { return dirty_.count(line) != 0; }
  int dirty_count() const { return static_cast<int>(dirty_.size()); }
  uint32_t context_bits(int ctx, bool all) const;

  int writes_seen = 0;  // WR messages on every link
  bool check_pready = false;  // judge bth_apb_pready in every cycle
  bool exact_lines = true;    // no other traffic, so the model knows every lines count

 private:
  void record_popped(uint32_t record);
  void check_range(CmdTxn& cmd);

  Env& env_;
  std::deque<CmdPtr> open_;
  std::map<uint64_t, DirtyLine> dirty_;
};

}  // namespace tb
