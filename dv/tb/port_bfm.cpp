// AXI4 manager model driving one subordinate port

#include "port_bfm.h"

#include <algorithm>
#include <cstdio>

namespace {
uint64_t next_serial = 1;
}

PortBfm::PortBfm(int port, uint64_t seed) : port_(port), rng_(seed) {}

void PortBfm::push(const TxnPtr& txn) {
  txn->port = port_;
  if (txn->write) {
    wr_queue_.push_back(txn);
  } else {
    rd_queue_.push_back(txn);
  }
}

void PortBfm::fault(uint64_t cycle, const std::string& text) {
  char buf[64];
  snprintf(buf, sizeof(buf), "cycle %llu port %d: ", static_cast<unsigned long long>(cycle), port_);
  if (faults.size() < 20) faults.push_back(buf + text);
}

void PortBfm::hold(const TxnPtr& txn, uint64_t address_from, uint64_t data_from) {
  holds_[txn.get()] = {address_from, data_from};
}

uint64_t PortBfm::offer_from(const TxnPtr& txn, bool data) const {
  if (holds_.empty()) return 0;
  auto it = holds_.find(txn.get());
  if (it == holds_.end()) return 0;
  return data ? it->second.second : it->second.first;
}

bool PortBfm::idle() const {
  return rd_queue_.empty() && wr_queue_.empty() && w_queue_.empty() && reads_open_ == 0 &&
         writes_open_ == 0;
}

uint64_t PortBfm::oldest_open(uint64_t now) const {
  uint64_t oldest = now;
  if (ar_on_) oldest = std::min(oldest, rd_queue_.front()->t_issue);
  if (aw_on_ || aw_held_) oldest = std::min(oldest, wr_queue_.front()->t_issue);
  for (const auto& [id, list] : rd_open_) {
    if (!list.empty() && list.front()->t_issue < oldest) oldest = list.front()->t_issue;
  }
  for (const auto& [id, list] : wr_open_) {
    if (!list.empty() && list.front()->t_issue < oldest) oldest = list.front()->t_issue;
  }
  return oldest;
}

void PortBfm::drive(SubPins& pins, uint64_t cycle) {
  std::uniform_int_distribution<int> percent(0, 99);

  // Offer the next read
  if (!ar_on_ && !rd_queue_.empty() && reads_open_ < knobs.max_reads &&
      cycle >= offer_from(rd_queue_.front(), false) && percent(rng_) >= knobs.ar_gap) {
    ar_on_ = true;
    AxiTxn& t = *rd_queue_.front();
    t.issued = true;
    t.t_issue = cycle;
    t.serial = next_serial++;
    if (on_issue) on_issue(rd_queue_.front());
  }
  pins.arvalid = ar_on_;
  if (ar_on_) {
    const AxiTxn& t = *rd_queue_.front();
    pins.arid = t.id;
    pins.araddr = t.addr;
    pins.arlen = static_cast<uint8_t>(t.len);
    pins.arsize = static_cast<uint8_t>(t.size);
    pins.arburst = static_cast<uint8_t>(t.burst);
    pins.aruser = t.user & 7;
  }

  // Offer the next write; its data may follow in the same cycle
  if (!aw_on_ && !aw_held_ && !wr_queue_.empty() && writes_open_ < knobs.max_writes &&
      cycle >= offer_from(wr_queue_.front(), false) && percent(rng_) >= knobs.aw_gap) {
    aw_on_ = true;
    AxiTxn& t = *wr_queue_.front();
    t.issued = true;
    t.t_issue = cycle;
    t.serial = next_serial++;
    w_queue_.push_back(wr_queue_.front());
    if (on_issue) on_issue(wr_queue_.front());

    // Hold the address back while the data goes ahead, as AXI4 allows
    if (knobs.w_first > 0 && percent(rng_) < knobs.w_first) {
      aw_on_ = false;
      aw_held_ = true;
      aw_release_ = cycle + 1 + rng_() % 8;
    }
  }
  if (aw_held_ && cycle >= aw_release_) {
    aw_held_ = false;
    aw_on_ = true;
  }
  pins.awvalid = aw_on_;
  if (aw_on_) {
    const AxiTxn& t = *wr_queue_.front();
    pins.awid = t.id;
    pins.awaddr = t.addr;
    pins.awlen = static_cast<uint8_t>(t.len);
    pins.awsize = static_cast<uint8_t>(t.size);
    pins.awburst = static_cast<uint8_t>(t.burst);
    pins.awuser = t.user & 15;
  }

  // Send write data in AW order
  if (!w_on_ && !w_queue_.empty() && cycle >= offer_from(w_queue_.front(), true) &&
      percent(rng_) >= knobs.w_gap) {
    w_on_ = true;
  }
  pins.wvalid = w_on_;
  if (w_on_) {
    const AxiTxn& t = *w_queue_.front();
    pins.wdata = t.wdata[w_beat_];
    pins.wstrb = t.wstrb[w_beat_];
    pins.wlast = w_beat_ == t.len;
  }

  // Stall responses at random
  r_ready_ = percent(rng_) >= knobs.r_stall;
  b_ready_ = percent(rng_) >= knobs.b_stall;
  pins.rready = r_ready_;
  pins.bready = b_ready_;
}

void PortBfm::sample(const SubPins& pins, uint64_t cycle) {
  char buf[256];

  // Check that stalled outputs hold
  if (have_last_ && last_.rvalid && !last_.rready) {
    if (!pins.rvalid || pins.rid != last_.rid || pins.rdata != last_.rdata ||
        pins.rresp != last_.rresp || pins.rlast != last_.rlast) {
      fault(cycle, "R changed or dropped while stalled");
    }
  }
  if (have_last_ && last_.bvalid && !last_.bready) {
    if (!pins.bvalid || pins.bid != last_.bid || pins.bresp != last_.bresp) {
      fault(cycle, "B changed or dropped while stalled");
    }
  }
  last_ = pins;
  have_last_ = true;

  // Open an accepted read
  if (pins.arvalid && pins.arready) {
    TxnPtr t = rd_queue_.front();
    rd_queue_.pop_front();
    ar_on_ = false;
    t->accepted = true;
    t->t_accept = cycle;
    holds_.erase(t.get());
    rd_open_[t->id].push_back(t);
    reads_open_++;
    if (on_accept) on_accept(t);
  }

  // Open an accepted write
  if (pins.awvalid && pins.awready) {
    TxnPtr t = wr_queue_.front();
    wr_queue_.pop_front();
    aw_on_ = false;
    t->accepted = true;
    t->t_accept = cycle;
    wr_open_[t->id].push_back(t);
    writes_open_++;
    if (on_accept) on_accept(t);
  }

  // Advance write data
  if (pins.wvalid && pins.wready) {
    AxiTxn& t = *w_queue_.front();
    w_on_ = false;
    if (w_beat_ == t.len) {
      t.wlast_sent = true;
      t.t_wlast = cycle;
      holds_.erase(&t);
      w_queue_.pop_front();
      w_beat_ = 0;
    } else {
      w_beat_++;
    }
  }

  // Collect read data
  if (pins.rvalid && pins.rready) {
    r_beats_++;
    auto it = rd_open_.find(pins.rid);
    if (it == rd_open_.end() || it->second.empty()) {
      snprintf(buf, sizeof(buf), "R beat for id %d with no read open", pins.rid);
      fault(cycle, buf);
    } else {
      TxnPtr t = it->second.front();
      if (t->rdata.empty()) {
        t->t_first = cycle;
        for (const auto& [id, list] : rd_open_) {
          if (id != pins.rid && !list.empty() && !list.front()->rdata.empty()) {
            snprintf(buf, sizeof(buf), "R beat of id %d interleaved into the burst of id %d",
                     pins.rid, id);
            fault(cycle, buf);
          }
        }
      }
      t->rdata.push_back(pins.rdata);
      t->rresp.push_back(pins.rresp);
      const bool last = static_cast<int>(t->rdata.size()) == t->beats();
      if (pins.rlast != last) {
        snprintf(buf, sizeof(buf), "id %d beat %zu of %d: RLAST %d", pins.rid, t->rdata.size(),
                 t->beats(), pins.rlast);
        fault(cycle, buf);
      }
      if (last || pins.rlast) {
        it->second.pop_front();
        reads_open_--;
        t->done = true;
        t->t_done = cycle;
        while (static_cast<int>(t->rdata.size()) < t->beats()) {
          t->rdata.push_back(SubBeat{});
          t->rresp.push_back(0xFF);
        }
        if (on_done) on_done(t);
      }
    }
  }

  // Match a write response
  if (pins.bvalid && pins.bready) {
    auto it = wr_open_.find(pins.bid);
    if (it == wr_open_.end() || it->second.empty()) {
      snprintf(buf, sizeof(buf), "B for id %d with no write open", pins.bid);
      fault(cycle, buf);
    } else {
      TxnPtr t = it->second.front();
      it->second.pop_front();
      writes_open_--;
      if (!t->wlast_sent) {
        snprintf(buf, sizeof(buf), "B for id %d before its last W beat", pins.bid);
        fault(cycle, buf);
      }
      t->bresp = pins.bresp;
      t->done = true;
      t->t_done = cycle;
      if (on_done) on_done(t);
    }
  }
}

void PortBfm::reset() {
  rd_queue_.clear();
  wr_queue_.clear();
  w_queue_.clear();
  rd_open_.clear();
  wr_open_.clear();
  reads_open_ = 0;
  writes_open_ = 0;
  w_beat_ = 0;
  ar_on_ = false;
  aw_on_ = false;
  aw_held_ = false;
  w_on_ = false;
  have_last_ = false;
  holds_.clear();
}

std::vector<std::string> PortBfm::describe_open() const {
  std::vector<std::string> lines;
  char buf[200];
  auto add = [&](const AxiTxn& t, const char* state) {
    snprintf(buf, sizeof(buf),
             "port %d %s id %d addr %010llx len %d size %d burst %d: %s, issued %llu, %zu beats in",
             port_, t.write ? "write" : "read", t.id, static_cast<unsigned long long>(t.addr), t.len,
             t.size, t.burst, state, static_cast<unsigned long long>(t.t_issue), t.rdata.size());
    lines.push_back(buf);
  };
  if (ar_on_) add(*rd_queue_.front(), "AR not accepted");
  if (aw_on_ || aw_held_) add(*wr_queue_.front(), "AW not accepted");
  for (const auto& [id, list] : rd_open_) {
    for (const auto& t : list) add(*t, "waiting for R");
  }
  for (const auto& [id, list] : wr_open_) {
    for (const auto& t : list) add(*t, t->wlast_sent ? "waiting for B" : "W not all taken");
  }
  return lines;
}
