// Verilated top behind the pin image

#pragma once

#include "pins.h"

class Vpt_llc;
class VerilatedContext;

class VerilatedDut : public Dut {
 public:
  explicit VerilatedDut(VerilatedContext* context);
  ~VerilatedDut() override;
  void apply(Pins& pins) override;
  void tick() override;
  void finish() override;
  bool failed() const override;

 private:
  static constexpr int kResetEdges = 3;
  VerilatedContext* context_;
  Vpt_llc* top_;
  int reset_edges_ = 0;
};
