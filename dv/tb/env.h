// Top-level test environment

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb_bfm.h"
#include "ddr_model.h"
#include "pins.h"
#include "port_bfm.h"
#include "ref_model.h"
#include "txn.h"

// Register map
namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kVersion = 0x004;
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kStatus = 0x00C;
constexpr uint16_t kScCfg = 0x010;
constexpr uint16_t kIrqEnable = 0x018;
constexpr uint16_t kIrqStatus = 0x014;
constexpr uint16_t kPartMask0 = 0x020;
constexpr uint16_t kCarCtrl = 0x040;
constexpr uint16_t kCarBaseLo = 0x044;
constexpr uint16_t kCarBaseHi = 0x048;
constexpr uint16_t kCarCmd = 0x04C;
constexpr uint16_t kMaintCmd = 0x060;
constexpr uint16_t kMaintStartLo = 0x064;
constexpr uint16_t kMaintStartHi = 0x068;
constexpr uint16_t kMaintEndLo = 0x06C;
constexpr uint16_t kMaintEndHi = 0x070;
constexpr uint16_t kMaintSel = 0x074;
constexpr uint16_t kStashBaseLo = 0x080;
constexpr uint16_t kStashBaseHi = 0x084;
constexpr uint16_t kStashCfg = 0x088;
constexpr uint16_t kStashStride = 16;
constexpr uint16_t kErrStatus = 0x100;
constexpr uint16_t kErrLoc = 0x104;
constexpr uint16_t kErrAddrLo = 0x108;
constexpr uint16_t kErrAddrHi = 0x10C;
constexpr uint16_t kErrCount = 0x110;
constexpr uint16_t kErrInj = 0x140;
constexpr uint16_t kErrInjBits = 0x144;
constexpr uint16_t kCntOccupancy0 = 0x200;
constexpr uint16_t kCntMisses0 = 0x204;
constexpr uint16_t kCntHits0 = 0x208;
constexpr uint16_t kCntStride = 16;
constexpr uint16_t kCntRetInserts = 0x280;
constexpr uint16_t kCntRetHits = 0x284;
constexpr uint16_t kCntClear = 0x28C;
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr int kCtrlSlicesShift = 1;
constexpr uint32_t kCtrlPolicy = 1u << 3;
constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusMemReady = 1u << 1;
constexpr uint32_t kStatusIdle = 1u << 2;
constexpr uint32_t kStatusEmpty = 1u << 3;
constexpr uint32_t kStatusCarLive = 1u << 4;
constexpr uint32_t kStatusCarBusy = 1u << 5;
constexpr uint32_t kStatusMaintBusy = 1u << 6;
constexpr uint32_t kCtrlRetEn = 1u << 4;
constexpr uint32_t kIrqErr = 1u << 0;
constexpr uint32_t kIrqMaintDone = 1u << 1;
constexpr uint32_t kMaintStart = 1u << 8;
constexpr uint32_t kMaintBusy = 1u << 31;
constexpr uint32_t kCarEnter = 1u << 0;
constexpr uint32_t kCarExit = 1u << 1;
}  // namespace reg

// Random traffic shape
struct TrafficShape {
  uint64_t base = 0;
  int lines = 256;
  int write_pct = 50;
  int max_len = 15;
  bool narrow = true;
  bool unaligned = true;
  bool fixed = true;
  bool wrap = true;
  bool sparse_strobes = true;
  uint8_t part = 0;
  bool random_part = false;
  // Spread lines over this many sets with 32 KiB strides, so sets overflow
  int conflict_sets = 0;
  // Draw line addresses (PA[39:6]) from this list instead, when it is not empty
  std::vector<uint64_t> pool;
};

class Env {
 public:
  Env(Dut* dut, uint64_t seed);
  void attach(Dut* dut) { dut_ = dut; }
  // Drain waits for STATUS.IDLE as well as for the models
  void wait_for_idle(bool on) { wait_idle_ = on; }

  // Clock and reset
  void step();
  void run(uint64_t cycles);
  void reset(int cycles = 8);
  bool wait_init(uint64_t timeout = 4000);
  void set_mem_ready(bool on);

  // Registers
  uint32_t apb_read(uint16_t addr, bool* slverr = nullptr);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  // Write whose access cycle (cycle 0 of a register write) is `access`, stepping up to it;
  // true when it completed there without PSLVERR
  bool apb_write_at(uint64_t access, uint16_t addr, uint32_t data);
  bool configure(bool enable, int slices_log2, bool plru = false);

  // Traffic
  TxnPtr read(int port, uint64_t addr, int len = 3, int size = 4, int burst = 1, int id = -1,
              uint8_t user = 0);
  TxnPtr write(int port, uint64_t addr, int len = 3, int size = 4, int burst = 1, int id = -1,
               uint8_t user = 0, bool full_strobes = true);
  TxnPtr random_txn(int port, const TrafficShape& shape);
  bool drain(uint64_t timeout = 200000);
  bool wait_done(const TxnPtr& txn, uint64_t timeout = 100000);
  // Read back every line written so far and check it
  bool readback(int port = 0);

  // Results
  void fault(const std::string& text);
  int collect_faults();
  bool ok() const { return faults.empty(); }
  void note(const char* format, ...);

  uint64_t cycle = 0;
  uint64_t seed;
  std::mt19937_64 rng;
  Pins pins;
  std::vector<std::unique_ptr<PortBfm>> port;
  DdrModel ddr;
  RefModel model;
  ApbBfm apb;
  std::vector<std::string> faults;
  bool hung = false;
  bool check_reset_quiet = true;
  uint64_t hang_limit = 20000;
  uint64_t reset_release = 0;
  uint64_t reads_done = 0;
  uint64_t writes_done = 0;

 private:
  void check_quiet();
  int ready_at(uint64_t cycle) const;

  Dut* dut_;
  std::vector<std::pair<uint64_t, bool>> ready_log_;
  bool in_reset_ = false;
  bool assert_seen_ = false;
  bool wait_idle_ = true;
  int reset_cycles_ = 0;
};
