// GPU port driver
#include "gpu_port.h"

#include <cinttypes>
#include <cstring>

#include "env.h"

namespace tb {

GpuPort::GpuPort(Env& env, int port) : env_(env), port_(port) {}

void GpuPort::push(const TxnPtr& txn) {
  txn->queued = env_.now;
  if (txn->write) {
    aw_queue_.push_back(txn);
    if (config.w_before_aw) w_queue_.push_back(txn);
  } else {
    ar_queue_.push_back(txn);
  }
}

bool GpuPort::idle() const { return ar_queue_.empty() && aw_queue_.empty() && w_queue_.empty() && outstanding_ == 0; }

Cycle GpuPort::oldest_accept() const {
  Cycle oldest = kNever;
  for (const auto& entry : reads_)
    for (const TxnPtr& txn : entry.second) oldest = std::min(oldest, txn->accepted);
  for (const auto& entry : writes_)
    for (const TxnPtr& txn : entry.second) oldest = std::min(oldest, txn->accepted);
  return oldest;
}

void GpuPort::bridge_reset() {
  auto drop = [](std::deque<TxnPtr>& queue) {
    for (const TxnPtr& txn : queue) txn->abandoned = true;
    queue.clear();
  };
  drop(ar_queue_);
  drop(aw_queue_);
  drop(w_queue_);
  for (auto& entry : reads_) drop(entry.second);
  for (auto& entry : writes_) drop(entry.second);
  for (auto& entry : atom_rs_) drop(entry.second);
  reads_.clear();
  writes_.clear();
  atom_rs_.clear();
  refused_rs_.clear();
  outstanding_ = 0;
  ar_shown_ = aw_shown_ = w_shown_ = false;
  r_held_ = b_held_ = false;
}

void GpuPort::drive(Pins& pins) {
  GpuPins& gpu = pins.gpu[port_];
  Random& rng = env_.rng;
  if (env_.in_reset()) {
    gpu.ar.valid = gpu.aw.valid = gpu.w.valid = false;
    gpu.rready = gpu.bready = false;
    return;
  }

  // Requests hold their payload until accepted
  if (!ar_shown_ && !ar_queue_.empty() && outstanding_ < config.max_outstanding && rng.chance(config.request_pct))
    ar_shown_ = true;
  if (!aw_shown_ && !aw_queue_.empty() && outstanding_ < config.max_outstanding && rng.chance(config.request_pct))
    aw_shown_ = true;
  if (!w_shown_ && !w_queue_.empty() && rng.chance(config.w_pct)) w_shown_ = true;

  if (ar_shown_) {
    gpu.ar = ar_queue_.front()->ax;
    gpu.ar.valid = true;
  } else {
    if (config.junk_when_idle) {
      gpu.ar.id = static_cast<int>(rng.below(256));
      gpu.ar.addr = rng.next() & 0xFFFFFFFFFFFFull;
      gpu.ar.len = static_cast<int>(rng.below(256));
      gpu.ar.user = static_cast<int>(rng.below(1024));
    }
    gpu.ar.valid = false;
  }
  if (aw_shown_) {
    gpu.aw = aw_queue_.front()->ax;
    gpu.aw.valid = true;
  } else {
    if (config.junk_when_idle) {
      gpu.aw.id = static_cast<int>(rng.below(256));
      gpu.aw.addr = rng.next() & 0xFFFFFFFFFFFFull;
      gpu.aw.user = static_cast<int>(rng.below(1024));
    }
    gpu.aw.valid = false;
  }
  if (w_shown_) {
    const AxiTxn& txn = *w_queue_.front();
    std::memcpy(gpu.w.data, &txn.wdata[txn.w_sent * kBeatBytes], kBeatBytes);
    gpu.w.strb = txn.wstrb[txn.w_sent];
    gpu.w.last = txn.w_sent == txn.ax.len;
    gpu.w.valid = true;
  } else {
    if (config.junk_when_idle) {
      for (uint8_t& byte : gpu.w.data) byte = rng.byte();
      gpu.w.strb = static_cast<uint32_t>(rng.next());
      gpu.w.last = rng.chance(50);
    }
    gpu.w.valid = false;
  }

  rready_ = rng.chance(config.r_ready_pct);
  bready_ = rng.chance(config.b_ready_pct);
  gpu.rready = rready_;
  gpu.bready = bready_;
}

// A valid that was not taken must stay, with the same payload
void GpuPort::check_stable(const Pins& pins) {
  const GpuPins& gpu = pins.gpu[port_];
  if (r_held_) {
    const bool same = gpu.r.valid && gpu.r.id == last_r_.id && gpu.r.resp == last_r_.resp &&
                      gpu.r.last == last_r_.last && std::memcmp(gpu.r.data, last_r_.data, kBeatBytes) == 0;
    if (!same) env_.error("port %d: R changed or dropped before its handshake (id %d)", port_, last_r_.id);
  }
  if (b_held_) {
    const bool same = gpu.b.valid && gpu.b.id == last_b_.id && gpu.b.resp == last_b_.resp;
    if (!same) env_.error("port %d: B changed or dropped before its handshake (id %d)", port_, last_b_.id);
  }
  r_held_ = gpu.r.valid && !rready_;
  b_held_ = gpu.b.valid && !bready_;
  last_r_ = gpu.r;
  last_b_ = gpu.b;
}

void GpuPort::finish(const TxnPtr& txn) {
  txn->done = true;
  txn->done_time = env_.now;
  --outstanding_;
  if (txn->on_done) txn->on_done(*txn);
}

void GpuPort::monitor(const Pins& pins) {
  const GpuPins& gpu = pins.gpu[port_];
  const Cycle now = env_.now;

  // Nothing is accepted in reset or before the arrays are initialised
  const bool initialising = env_.in_reset() || now < env_.reset_released + kInitCycles;
  if (!env_.reset_settled()) return;
  if (initialising && (gpu.awready || gpu.arready || gpu.wready))
    env_.error("port %d: ready raised %s (AW %d, W %d, AR %d)", port_,
               env_.in_reset() ? "in reset" : "before the 512-cycle initialisation ended", gpu.awready, gpu.wready,
               gpu.arready);
  if (env_.in_reset()) {
    if (gpu.r.valid || gpu.b.valid) env_.error("port %d: valid in reset (R %d, B %d)", port_, gpu.r.valid, gpu.b.valid);
    return;
  }
  check_stable(pins);

  // AR
  if (ar_shown_ && gpu.arready) {
    TxnPtr txn = ar_queue_.front();
    ar_queue_.pop_front();
    ar_shown_ = false;
    txn->accepted = now;
    reads_[txn->ax.id].push_back(txn);
    ++outstanding_;
    env_.model.txn_accepted(*txn);
  }

  // AW
  if (aw_shown_ && gpu.awready) {
    TxnPtr txn = aw_queue_.front();
    aw_queue_.pop_front();
    aw_shown_ = false;
    txn->accepted = now;
    writes_[txn->ax.id].push_back(txn);
    if (txn->is_atomic()) atom_rs_[txn->ax.id].push_back(txn);
    if (!config.w_before_aw) w_queue_.push_back(txn);
    ++outstanding_;
    env_.model.txn_accepted(*txn);
  }

  // W
  if (w_shown_ && gpu.wready) {
    TxnPtr txn = w_queue_.front();
    w_shown_ = false;
    if (++txn->w_sent > txn->ax.len) {
      txn->wlast_time = now;
      w_queue_.pop_front();
    }
  }

  // R
  if (gpu.r.valid) {
    const int id = gpu.r.id;
    auto& reads = reads_[id];
    auto& atoms = atom_rs_[id];
    auto& refused = refused_rs_[id];
    if (reads.empty() && atoms.empty() && !refused.empty()) {
      if (rready_) {
        if (gpu.r.resp != kRespSlverr || !gpu.r.last)
          env_.error("port %d: R of a refused atomic id %d with response %d and RLAST %d", port_, id, gpu.r.resp,
                     gpu.r.last);
        refused.pop_front();
      }
    } else if (reads.empty() && atoms.empty()) {
      env_.error("port %d: R with id %d and no read of that id outstanding", port_, id);
    } else if (rready_) {
      if (!reads.empty()) {
        TxnPtr txn = reads.front();
        ReadBeat beat;
        beat.time = now;
        beat.resp = gpu.r.resp;
        beat.last = gpu.r.last;
        std::memcpy(beat.data, gpu.r.data, kBeatBytes);
        txn->beats.push_back(beat);
        const int index = static_cast<int>(txn->beats.size()) - 1;
        if (index == 0 && record_latency) read_latencies.push_back({txn->accepted, now});
        const bool final_beat = index == txn->ax.len;
        if (beat.last != final_beat)
          env_.error("port %d read id %d addr %#" PRIx64 ": RLAST %d on beat %d of %d", port_, id, txn->ax.addr,
                     beat.last, index, txn->ax.len + 1);
        env_.model.read_beat(*txn, index);
        if (final_beat) {
          reads.pop_front();
          finish(txn);
        }
      } else {
        TxnPtr txn = atoms.front();
        atoms.pop_front();
        ReadBeat beat;
        beat.time = now;
        beat.resp = gpu.r.resp;
        beat.last = gpu.r.last;
        std::memcpy(beat.data, gpu.r.data, kBeatBytes);
        txn->beats.push_back(beat);
        if (!beat.last) env_.error("port %d atomic id %d: its R beat lacks RLAST", port_, id);
        env_.model.atomic_old_value(*txn);
      }
    }
  }

  // B
  if (gpu.b.valid) {
    const int id = gpu.b.id;
    auto& writes = writes_[id];
    if (writes.empty()) {
      env_.error("port %d: B with id %d and no write of that id outstanding", port_, id);
    } else {
      TxnPtr txn = writes.front();
      if (txn->wlast_time >= now)
        env_.error("port %d write id %d: B valid before its last W beat was accepted", port_, id);
      // A refused atomic may be answered on B alone
      auto& atoms = atom_rs_[id];
      if (txn->is_atomic() && !atoms.empty() && atoms.front() == txn) {
        if (env_.model.static_response(*txn) == kRespOkay) {
          env_.error("port %d atomic id %d: B valid before its R", port_, id);
        } else if (bready_) {
          refused_rs_[id].push_back(txn);
          atoms.pop_front();
        }
      }
      if (bready_) {
        writes.pop_front();
        txn->bresp = gpu.b.resp;
        env_.model.write_done(*txn);
        finish(txn);
      }
    }
  }
}

}  // namespace tb
