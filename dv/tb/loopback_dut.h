// Behavioural memory behind the pins, for the harness self-test

#pragma once

#include <cstdint>
#include <deque>
#include <random>

#include "ddr_model.h"
#include "pins.h"

// Answers the subordinate ports from the DDR model's image with in-order responses,
// so the models and checkers can be exercised without the design.
class LoopbackDut : public Dut {
 public:
  LoopbackDut(DdrModel* memory, uint64_t seed, int fault_kind)
      : memory_(memory), rng_(seed), fault_kind_(fault_kind) {}
  void apply(Pins& pins) override;
  void tick() override;

 private:
  struct Burst {
    bool write;
    uint8_t id;
    uint64_t addr;
    int len;
    int size;
    int burst;
    bool refused;
    uint64_t ready_at;
    int beat;
    bool shown;
    SubBeat data;
  };

  DdrModel* memory_;
  std::mt19937_64 rng_;
  // Planted fault for the negative self-test: 1 read data, 2 lost write, 3 RLAST
  int fault_kind_;
  uint64_t beats_ = 0;
  Pins last_{};
  uint64_t cycle_ = 0;
  uint64_t since_reset_ = 0;
  int sync_[2] = {0, 0};
  uint32_t ctrl_ = 2u << 1;
  std::deque<Burst> reads_[kNumPorts];
  std::deque<Burst> writes_[kNumPorts];
  std::deque<Burst> w_wait_[kNumPorts];
  bool ready_bits_[kNumPorts][3] = {};
};
