// Top-level pin image

#pragma once

#include <array>
#include <cstdint>

constexpr int kNumPorts = 5;
constexpr int kSubBytes = 16;
constexpr int kMgrBytes = 32;
constexpr int kLineBytes = 64;
constexpr int kMaxOutstanding = 32;

using SubBeat = std::array<uint8_t, kSubBytes>;
using MgrBeat = std::array<uint8_t, kMgrBytes>;
using LineData = std::array<uint8_t, kLineBytes>;

// One AXI4 subordinate port, seen from the block
struct SubPins {
  bool awvalid = false;
  bool awready = false;
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awuser = 0;
  bool wvalid = false;
  bool wready = false;
  SubBeat wdata{};
  uint16_t wstrb = 0;
  bool wlast = false;
  bool bvalid = false;
  bool bready = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool arvalid = false;
  bool arready = false;
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t aruser = 0;
  bool rvalid = false;
  bool rready = false;
  uint8_t rid = 0;
  SubBeat rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
};

// The 256-bit manager port, seen from the block
struct MgrPins {
  bool awvalid = false;
  bool awready = false;
  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  bool awuser = false;
  bool wvalid = false;
  bool wready = false;
  MgrBeat wdata{};
  uint32_t wstrb = 0;
  bool wlast = false;
  bool bvalid = false;
  bool bready = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool arvalid = false;
  bool arready = false;
  uint8_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  bool rvalid = false;
  bool rready = false;
  uint8_t rid = 0;
  MgrBeat rdata{};
  uint8_t rresp = 0;
  bool rlast = false;
};

struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

struct Pins {
  bool rst_n = false;
  std::array<SubPins, kNumPorts> s{};
  MgrPins m{};
  ApbPins apb{};
  bool irq_err = false;
  bool irq_maint = false;
  bool mem_ready = false;
};

// Design under test behind the pin image
class Dut {
 public:
  virtual ~Dut() = default;
  // Drive inputs and settle; outputs are valid afterwards
  virtual void apply(Pins& pins) = 0;
  // Rising clock edge
  virtual void tick() = 0;
  virtual void finish() {}
  virtual bool failed() const { return false; }
};
