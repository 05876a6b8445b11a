// APB4 register master
#include "apb_master.h"

#include "env.h"

namespace tb {

ApbPtr ApbMaster::read(uint32_t addr) {
  auto txn = std::make_shared<ApbTxn>();
  txn->addr = addr;
  queue_.push_back(txn);
  return txn;
}

ApbPtr ApbMaster::write(uint32_t addr, uint32_t data, uint32_t strb) {
  auto txn = std::make_shared<ApbTxn>();
  txn->write = true;
  txn->strb = strb;
  txn->addr = addr;
  txn->wdata = data;
  queue_.push_back(txn);
  return txn;
}

void ApbMaster::bridge_reset() {
  if (hold_through_reset) return;
  queue_.clear();
  current_.reset();
  access_ = false;
}

void ApbMaster::drive(Pins& pins) {
  ApbPins& apb = pins.apb;
  if (!current_ && !queue_.empty() && (!env_.in_reset() || hold_through_reset)) {
    current_ = queue_.front();
    queue_.pop_front();
    access_ = false;
  }
  apb.psel = current_ != nullptr;
  apb.penable = current_ && access_;
  if (current_) {
    apb.pwrite = current_->write;
    apb.paddr = current_->addr;
    apb.pwdata = current_->wdata;
    apb.pstrb = current_->write ? current_->strb : 0;
    apb.pprot = current_->prot;
  }
}

void ApbMaster::monitor(const Pins& pins) {
  if (!current_) return;
  if (!access_) {
    access_ = true;
    return;
  }
  if (!pins.apb.pready) {
    ++current_->wait_states;
    return;
  }
  current_->rdata = pins.apb.prdata;
  current_->slverr = pins.apb.pslverr;
  current_->done = true;
  current_->done_time = env_.now;
  current_.reset();
  access_ = false;
}

}  // namespace tb
