// APB4 requester model

#include "apb_bfm.h"

#include <cstdio>

void ApbBfm::drive(ApbPins& pins) {
  if (phase_ == Phase::kIdle && !queue_.empty()) phase_ = Phase::kSetup;
  pins.psel = phase_ != Phase::kIdle;
  pins.penable = phase_ == Phase::kAccess;
  if (phase_ != Phase::kIdle) {
    const ApbOp& op = *queue_.front();
    pins.pwrite = op.write;
    pins.paddr = op.addr;
    pins.pwdata = op.write ? op.wdata : 0;
    pins.pstrb = op.write ? op.strb : 0;
    pins.pprot = 0;
  }
}

void ApbBfm::sample(const ApbPins& pins, uint64_t cycle) {
  if (phase_ == Phase::kSetup) {
    phase_ = Phase::kAccess;
    return;
  }
  if (phase_ != Phase::kAccess) return;

  // Wait states come only while the block leaves reset
  if (!pins.pready) {
    if (++waits_ > 4) {
      char buf[128];
      snprintf(buf, sizeof(buf), "cycle %llu apb: PREADY low for %d access cycles of %03x",
               static_cast<unsigned long long>(cycle), waits_, queue_.front()->addr);
      if (faults.size() < 20) faults.push_back(buf);
    }
    return;
  }
  waits_ = 0;
  ApbOp& op = *queue_.front();
  op.rdata = pins.prdata;
  op.slverr = pins.pslverr;
  op.done = true;
  op.t_done = cycle;
  queue_.pop_front();
  phase_ = Phase::kIdle;
}

void ApbBfm::reset() {
  queue_.clear();
  waits_ = 0;
  phase_ = Phase::kIdle;
}
