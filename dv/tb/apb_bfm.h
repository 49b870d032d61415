// APB4 requester model

#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "pins.h"

struct ApbOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  // Result
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t t_done = 0;
};

class ApbBfm {
 public:
  void push(ApbOp* op) { queue_.push_back(op); }
  void drive(ApbPins& pins);
  void sample(const ApbPins& pins, uint64_t cycle);
  void reset();
  bool idle() const { return queue_.empty(); }

  std::vector<std::string> faults;

 private:
  enum class Phase { kIdle, kSetup, kAccess };
  std::deque<ApbOp*> queue_;
  Phase phase_ = Phase::kIdle;
  int waits_ = 0;
};
