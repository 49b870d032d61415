// Register write legality

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "axi_util.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kExitKeep = 0;
constexpr int kExitFlush = 1;
constexpr int kExitDiscard = 2;
constexpr uint32_t kCtrlProbePar = 1u << 5;
constexpr uint32_t kStashEn = 1u << 31;
constexpr uint32_t kStatusMoving = reg::kStatusIdle | reg::kStatusEmpty | reg::kStatusCarLive |
                                   reg::kStatusCarBusy | reg::kStatusMaintBusy;
constexpr uint32_t kStatusCommands =
    reg::kStatusCarLive | reg::kStatusCarBusy | reg::kStatusMaintBusy;

// Register map

struct Register {
  uint16_t addr;
  std::string name;
  // Bits a legal write stores and reads back
  uint32_t stored;
  bool counter;
};

const std::vector<Register>& register_map() {
  static const std::vector<Register> map = [] {
    std::vector<Register> m = {
        {reg::kId, "ID", 0, false},
        {reg::kVersion, "VERSION", 0, false},
        {reg::kCtrl, "CTRL", 0x3F, false},
        {reg::kStatus, "STATUS", 0, false},
        {reg::kScCfg, "SC_CFG", 0x73F, false},
        {reg::kIrqStatus, "IRQ_STATUS", 0, false},
        {reg::kIrqEnable, "IRQ_ENABLE", 0x3, false},
    };
    for (int n = 0; n < kParts; n++) {
      m.push_back({static_cast<uint16_t>(reg::kPartMask0 + 4 * n),
                   "PART_MASK" + std::to_string(n), 0xFFFF, false});
    }
    const std::vector<Register> middle = {
        {reg::kCarCtrl, "CAR_CTRL", 0x731F, false},
        {reg::kCarBaseLo, "CAR_BASE_LO", 0xFFFFFFFF, false},
        {reg::kCarBaseHi, "CAR_BASE_HI", 0xFF, false},
        {reg::kCarCmd, "CAR_CMD", 0, false},
        {reg::kMaintCmd, "MAINT_CMD", 0x33, false},
        {reg::kMaintStartLo, "MAINT_START_LO", 0xFFFFFFFF, false},
        {reg::kMaintStartHi, "MAINT_START_HI", 0xFF, false},
        {reg::kMaintEndLo, "MAINT_END_LO", 0xFFFFFFFF, false},
        {reg::kMaintEndHi, "MAINT_END_HI", 0xFF, false},
        {reg::kMaintSel, "MAINT_SEL", 0x003F1FF7, false},
    };
    m.insert(m.end(), middle.begin(), middle.end());
    for (int r = 0; r < 3; r++) {
      const uint16_t offset = static_cast<uint16_t>(reg::kStashStride * r);
      const std::string radio = "STASH" + std::to_string(r);
      m.push_back({static_cast<uint16_t>(reg::kStashBaseLo + offset), radio + "_BASE_LO",
                   0xFFFFFFFF, false});
      m.push_back({static_cast<uint16_t>(reg::kStashBaseHi + offset), radio + "_BASE_HI", 0xFF,
                   false});
      m.push_back({static_cast<uint16_t>(reg::kStashCfg + offset), radio + "_CFG", 0xF7FF00F3,
                   false});
    }
    const std::vector<Register> errors = {
        {reg::kErrStatus, "ERR_STATUS", 0, false},
        {reg::kErrLoc, "ERR_LOC", 0, false},
        {reg::kErrAddrLo, "ERR_ADDR_LO", 0, false},
        {reg::kErrAddrHi, "ERR_ADDR_HI", 0, false},
        {reg::kErrCount, "ERR_COUNT", 0, false},
        {reg::kErrInj, "ERR_INJ", 0x1F, false},
        {reg::kErrInjBits, "ERR_INJ_BITS", 0x01FF01FF, false},
    };
    m.insert(m.end(), errors.begin(), errors.end());
    for (int p = 0; p < kParts; p++) {
      const uint16_t offset = static_cast<uint16_t>(reg::kCntStride * p);
      m.push_back({static_cast<uint16_t>(reg::kCntOccupancy0 + offset),
                   "CNT_OCCUPANCY" + std::to_string(p), 0, true});
      m.push_back({static_cast<uint16_t>(reg::kCntMisses0 + offset),
                   "CNT_MISSES" + std::to_string(p), 0, true});
      m.push_back({static_cast<uint16_t>(reg::kCntHits0 + offset), "CNT_HITS" + std::to_string(p),
                   0, true});
    }
    m.push_back({reg::kCntRetInserts, "CNT_RET_INSERTS", 0, true});
    m.push_back({reg::kCntRetHits, "CNT_RET_HITS", 0, true});
    m.push_back({reg::kCntClear, "CNT_CLEAR", 0, false});
    return m;
  }();
  return map;
}

const Register* find_register(uint16_t addr) {
  for (const Register& r : register_map()) {
    if (r.addr == addr) return &r;
  }
  return nullptr;
}

std::string hex32(uint32_t value) {
  char buf[16];
  snprintf(buf, sizeof(buf), "%08x", value);
  return buf;
}

// One APB transfer started now: setup in this cycle, access in the next
ApbOp transfer(Env& env, bool write, uint16_t addr, uint32_t data, uint8_t strobes = 0xF) {
  ApbOp op;
  op.write = write;
  op.addr = addr;
  op.wdata = data;
  op.strb = strobes;
  env.apb.push(&op);
  for (int i = 0; i < 64 && !op.done; i++) env.step();
  if (!op.done) {
    env.fault("APB transfer to " + hex32(addr) + " did not complete");
    env.apb.reset();
    env.hung = true;
  }
  return op;
}

// Register state that refused writes must keep

class RegisterCheck {
 public:
  explicit RegisterCheck(Env& env) : env_(env) {}

  void take();
  bool compare(const std::string& what);
  bool legal(uint16_t addr, uint32_t value, const std::string& what);
  bool refuse(uint16_t addr, uint32_t value, const std::string& what, uint8_t strobes = 0xF,
              bool sweep = true);
  uint32_t expected(uint16_t addr) const {
    auto it = values_.find(addr);
    return it == values_.end() ? 0 : it->second;
  }
  void note_summary();

  // Set while a command runs or traffic moves: MAINT_DONE and the counters may change
  bool moving_state = false;
  int refusals = 0;
  int accepted = 0;

 private:
  uint32_t moving(const Register& r) const;

  Env& env_;
  std::map<uint16_t, uint32_t> values_;
};

uint32_t RegisterCheck::moving(const Register& r) const {
  if (r.addr == reg::kStatus) return kStatusMoving;
  if (r.addr == reg::kMaintCmd) return reg::kMaintBusy;
  if (r.addr == reg::kIrqStatus) return moving_state ? reg::kIrqMaintDone : 0;
  if (r.counter) return moving_state ? ~0u : 0;
  return 0;
}

// Read every mapped register as the state to keep
void RegisterCheck::take() {
  for (const Register& r : register_map()) {
    bool err = false;
    values_[r.addr] = env_.apb_read(r.addr, &err);
    if (err) env_.fault("read of mapped register " + r.name + " answered PSLVERR");
  }
}

// Every mapped register must read as taken, apart from the fields that move by themselves
bool RegisterCheck::compare(const std::string& what) {
  bool same = true;
  for (const Register& r : register_map()) {
    bool err = false;
    const uint32_t got = env_.apb_read(r.addr, &err);
    const uint32_t keep = ~moving(r);
    if (err) env_.fault(what + ": read of mapped register " + r.name + " answered PSLVERR");
    if ((got & keep) == (values_[r.addr] & keep)) continue;
    env_.fault(what + ": " + r.name + " reads " + hex32(got) + ", was " + hex32(values_[r.addr]));
    values_[r.addr] = got;
    same = false;
  }
  return same;
}

// Legal write: OKAY, and the register then holds the stored bits of the value
bool RegisterCheck::legal(uint16_t addr, uint32_t value, const std::string& what) {
  accepted++;
  const ApbOp op = transfer(env_, true, addr, value);
  if (op.slverr) {
    env_.fault(what + ": legal write of " + hex32(value) + " to " + hex32(addr) +
               " answered PSLVERR");
    return false;
  }
  const Register* r = find_register(addr);
  if (!r || r->stored == 0) return true;
  bool err = false;
  const uint32_t got = env_.apb_read(addr, &err);
  values_[addr] = got;
  if ((got & r->stored) == (value & r->stored) && !err) return true;
  env_.fault(what + ": " + r->name + " reads " + hex32(got) + " after a legal write of " +
             hex32(value));
  return false;
}

// Illegal write: PSLVERR, and no register changes; without `sweep` only the target is read
bool RegisterCheck::refuse(uint16_t addr, uint32_t value, const std::string& what,
                           uint8_t strobes, bool sweep) {
  refusals++;
  const ApbOp op = transfer(env_, true, addr, value, strobes);
  bool ok = true;
  if (!op.slverr) {
    char buf[64];
    snprintf(buf, sizeof(buf), " with PSTRB %x", strobes);
    env_.fault(what + ": illegal write of " + hex32(value) + " to " + hex32(addr) +
               (strobes == 0xF ? std::string() : std::string(buf)) + " completed without PSLVERR");
    ok = false;
  }
  if (sweep) return compare(what) && ok;
  const Register* r = find_register(addr);
  if (!r) return ok;
  const uint32_t got = env_.apb_read(addr);
  const uint32_t keep = ~moving(*r);
  if ((got & keep) == (values_[addr] & keep)) return ok;
  env_.fault(what + ": " + r->name + " reads " + hex32(got) + ", was " + hex32(values_[addr]));
  values_[addr] = got;
  return false;
}

void RegisterCheck::note_summary() {
  env_.note("%d illegal writes refused and %d legal writes accepted as checked", refusals,
            accepted);
}

// Effects at the ports

// What a refused command must leave alone
struct Quiet {
  uint32_t status = 0;
  uint32_t irq = 0;
  uint64_t reads = 0;
  uint64_t writes = 0;
};

Quiet mark_quiet(Env& env) {
  Quiet q;
  q.status = env.apb_read(reg::kStatus) & kStatusCommands;
  q.irq = env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone;
  q.reads = env.ddr.reads;
  q.writes = env.ddr.writes;
  return q;
}

// No command started: the busy flags stay, and no MAINT_DONE or memory traffic follows
void expect_quiet(Env& env, const Quiet& q, const std::string& what, uint64_t cycles = 300) {
  const uint32_t soon = env.apb_read(reg::kStatus) & kStatusCommands;
  env.run(cycles);
  const uint32_t later = env.apb_read(reg::kStatus) & kStatusCommands;
  const uint32_t irq = env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone;
  if (soon != q.status || later != q.status) {
    env.fault(what + ": STATUS command flags went from " + hex32(q.status) + " to " + hex32(soon) +
              ", then " + hex32(later));
  }
  if (irq != q.irq || (!q.irq && env.pins.irq_maint)) {
    env.fault(what + ": MAINT_DONE raised after a refused write");
  }
  if (env.ddr.reads != q.reads || env.ddr.writes != q.writes) {
    env.fault(what + ": memory traffic after a refused write");
  }
}

// STATUS must show `bits` set; false once the window has closed
bool inside(Env& env, uint32_t bits, const std::string& what) {
  const uint32_t status = env.apb_read(reg::kStatus);
  if ((status & bits) == bits) return true;
  env.fault(what + ": STATUS " + hex32(status) +
            " shows the window closed, so the case was not checked");
  return false;
}

// Illegal write inside a busy window, timed by STATUS before and after
void refuse_inside(Env& env, RegisterCheck& regs, uint32_t bits, uint16_t addr, uint32_t value,
                   const std::string& what) {
  if (!inside(env, bits, what + " (before)")) return;
  regs.refuse(addr, value, what, 0xF, false);
  inside(env, bits, what + " (after)");
}

// Waits for MAINT_DONE; then none may follow for `quiet` cycles
uint64_t one_done(Env& env, const std::string& what, uint64_t quiet = 1500) {
  const uint64_t done = maint_wait(env, what.c_str());
  if (!done) return 0;
  env.run(quiet);
  if (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) {
    env.fault(what + ": a second MAINT_DONE followed, so a refused command ran");
    must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS");
  }
  return done;
}

// Waits until no command runs; returns the MAINT_DONE count seen
int settle(Env& env, uint64_t timeout = 200000) {
  int dones = 0;
  const uint64_t start = env.cycle;
  while (!env.hung && env.cycle - start < timeout) {
    const uint32_t status = env.apb_read(reg::kStatus);
    if (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) {
      dones++;
      must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS");
    }
    if (!(status & (reg::kStatusCarBusy | reg::kStatusMaintBusy))) {
      env.run(8);
      if (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) {
        dones++;
        must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS");
      }
      return dones;
    }
    env.run(32);
  }
  env.fault("commands did not finish");
  env.hung = true;
  return dones;
}

// Lines

// Whole-line writes to consecutive lines from `first`, spread over the ports
void write_lines(Env& env, uint64_t first, int count, uint8_t part = 0) {
  for (int i = 0; i < count; i++) {
    env.write(i % kNumPorts, (first + static_cast<uint64_t>(i)) * kLineBytes, 3, 4, kBurstIncr, -1,
              part);
  }
}

// Memory reads caused by reading every line once more
uint64_t reread(Env& env, const std::vector<uint64_t>& lines) {
  const uint64_t before = env.ddr.reads;
  for (size_t i = 0; i < lines.size(); i++) {
    env.read(static_cast<int>(i % kNumPorts), lines[i] * kLineBytes, 3, 4, kBurstIncr);
  }
  env.drain();
  return env.ddr.reads - before;
}

// CAR window of `ways` ways at `area` rounded up to its alignment
struct Window {
  uint64_t base = 0;
  uint64_t size = 0;
  uint64_t align = 0;
  std::vector<uint64_t> lines() const {
    std::vector<uint64_t> out;
    for (uint64_t a = base; a < base + size; a += kLineBytes) out.push_back(a / kLineBytes);
    return out;
  }
};

Window make_window(int slices_log2, int ways, uint64_t area) {
  Window w;
  w.size = static_cast<uint64_t>(ways) * (1ULL << slices_log2) * kWay;
  w.align = 1;
  while (w.align < w.size) w.align <<= 1;
  w.base = (area + w.align - 1) / w.align * w.align;
  return w;
}

uint32_t car_ctrl(int ways, int exit_mode, int part) {
  return static_cast<uint32_t>(ways) | (static_cast<uint32_t>(exit_mode) << 8) |
         (static_cast<uint32_t>(part) << 12);
}

// Sets CAR_CTRL and CAR_BASE while CAR is idle
void set_car(RegisterCheck& regs, const Window& w, int ways, int exit_mode, int part) {
  regs.legal(reg::kCarCtrl, car_ctrl(ways, exit_mode, part), "CAR_CTRL while CAR is idle");
  regs.legal(reg::kCarBaseLo, static_cast<uint32_t>(w.base), "CAR_BASE_LO while CAR is idle");
  regs.legal(reg::kCarBaseHi, static_cast<uint32_t>(w.base >> 32), "CAR_BASE_HI while CAR is idle");
}

// Starts a legal entry; the model holds old data until entry_done
uint64_t start_entry(Env& env, RegisterCheck& regs) {
  const uint64_t start = env.cycle;
  env.model.pin(start);
  if (!regs.legal(reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER while CAR is idle")) {
    env.hung = true;
  }
  return start;
}

// Waits for the window to go live and gives the model its zeroed lines
bool entry_done(Env& env, const Window& w, uint64_t start, const std::string& what) {
  const uint64_t done = one_done(env, what, 200);
  env.model.unpin(start);
  if (!done) return false;
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, reg::kStatusCarLive,
             (what + ": STATUS").c_str());
  const LineData zero{};
  for (uint64_t line : w.lines()) env.model.set_line(line, zero);
  env.model.car_live(w.base, w.size, env.cycle);
  env.note("%s: live %llu cycles after ENTER", what.c_str(),
           static_cast<unsigned long long>(done - start));
  return true;
}

// The live window must still hit: reads of a few of its lines cause no memory traffic
void expect_live(Env& env, const Window& w, const std::string& what) {
  expect_reg(env, reg::kStatus, reg::kStatusCarLive, reg::kStatusCarLive,
             (what + ": STATUS").c_str());
  const auto lines = w.lines();
  const std::vector<uint64_t> sample = {lines.front(), lines[lines.size() / 2], lines.back()};
  if (reread(env, sample) != 0) env.fault(what + ": a read of the live window reached memory");
}

// Tests

// Unmapped addresses, partial strobes and the value rules on an idle block
void test_values(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  const int slices = 1 << slices_log2;
  if (!bring_up(env, true, slices_log2)) return;
  RegisterCheck regs(env);
  env.note("value rules with %d slices", slices);

  // Give the log, the counters and the interrupt registers values to keep
  must_write(env, reg::kIrqEnable, reg::kIrqErr | reg::kIrqMaintDone, "IRQ_ENABLE");
  const uint64_t bad = 0x2468A0ULL;
  env.ddr.set_error(bad, true, env.cycle);
  TxnPtr failed = env.read(0, bad * kLineBytes, 3, 4, kBurstIncr);
  failed->expect_resp = kRespSlverr;
  const uint64_t area = 0x135700ULL;
  write_lines(env, area, 24, 3);
  if (!env.drain()) return;
  env.ddr.set_error(bad, false, env.cycle);
  for (uint64_t i = 0; i < 24; i += 3) {
    env.read(1, (area + i) * kLineBytes, 3, 4, kBurstIncr, -1, 4);
  }
  if (!env.drain()) return;
  regs.take();

  // Write unmapped words next to mapped ones, comparing after each
  env.note("unmapped addresses");
  const std::vector<uint16_t> near = {0x01C, 0x050, 0x054, 0x05C, 0x078, 0x07C, 0x08C, 0x09C,
                                      0x0AC, 0x0B0, 0x0FC, 0x114, 0x13C, 0x148, 0x1FC, 0x20C,
                                      0x27C, 0x288, 0x290, 0x2FC, 0x300, 0x800, 0xFFC};
  auto unmapped_read = [&](uint16_t addr) {
    bool err = false;
    const uint32_t got = env.apb_read(addr, &err);
    if (!err || got != 0) {
      env.fault("read of unmapped " + hex32(addr) + " returned " + hex32(got) + " with PSLVERR " +
                std::to_string(err) + ", expected zero with PSLVERR");
    }
  };
  for (uint16_t addr : near) {
    unmapped_read(addr);
    regs.refuse(addr, 0xFFFFFFFF, "write of unmapped " + hex32(addr));
  }

  // Write every other unmapped word, comparing in groups
  int group = 0;
  uint16_t group_first = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    const uint16_t a = static_cast<uint16_t>(addr);
    if (find_register(a) || std::find(near.begin(), near.end(), a) != near.end()) continue;
    if (group == 0) group_first = a;
    unmapped_read(a);
    if (env.apb_write(a, 0x5A5A0F0Fu ^ addr)) {
      env.fault("write of unmapped " + hex32(a) + " completed without PSLVERR");
    }
    if (++group == 96 || addr == 0xFFC) {
      regs.compare("writes of unmapped " + hex32(group_first) + " to " + hex32(a));
      group = 0;
    }
  }
  if (env.hung) return;

  // Read unaligned addresses; the specification names no rule for them, so only report
  for (uint16_t addr : {0x001, 0x00A, 0x013}) {
    bool err = false;
    const uint32_t got = env.apb_read(addr, &err);
    env.note("observed: read of unaligned %03x returns %08x, PSLVERR %d", addr, got, err);
  }

  // Write every writable register with partial strobes and a value legal with all of them
  env.note("partial strobes");
  struct Case {
    uint16_t addr;
    uint32_t value;
  };
  std::vector<Case> cases = {
      {reg::kCtrl,
       regs.expected(reg::kCtrl) ^ (reg::kCtrlPolicy | reg::kCtrlRetEn | kCtrlProbePar)},
      {reg::kScCfg, 7u | (2u << 8)},
      {reg::kIrqEnable, 0},
      {reg::kCarCtrl, car_ctrl(2, kExitFlush, 3)},
      {reg::kCarBaseLo, 0x40000000u},
      {reg::kCarBaseHi, 0x3},
      {reg::kMaintCmd, 0x32},
      {reg::kMaintStartLo, 0x00012340u},
      {reg::kMaintStartHi, 0x1},
      {reg::kMaintEndLo, 0x00056780u},
      {reg::kMaintEndHi, 0x2},
      {reg::kMaintSel, 5u | (77u << 4) | (9u << 16)},
      {reg::kErrInj, kInjTag | kInjDouble | (1u << 2)},
      {reg::kErrInjBits, 0x00070003u},
  };
  for (int n = 0; n < kParts; n++) {
    cases.push_back({static_cast<uint16_t>(reg::kPartMask0 + 4 * n), 0x00F0u << (n % 3)});
  }
  for (int r = 0; r < 3; r++) {
    const uint16_t offset = static_cast<uint16_t>(reg::kStashStride * r);
    const uint32_t number = static_cast<uint32_t>(r + 1);
    cases.push_back({static_cast<uint16_t>(reg::kStashBaseLo + offset), 0x00100000u * number});
    cases.push_back({static_cast<uint16_t>(reg::kStashBaseHi + offset), number});
    cases.push_back({static_cast<uint16_t>(reg::kStashCfg + offset),
                     1u | (3u << 4) | (4u << 16) | (static_cast<uint32_t>(r + 2) << 28)});
  }
  static const uint8_t kStrobes[] = {0x0, 0x1, 0x2, 0x3, 0x4, 0x5, 0x6, 0x7,
                                     0x8, 0x9, 0xA, 0xB, 0xC, 0xD, 0xE};
  int pick = 0;
  for (const Case& c : cases) {
    const std::string name = find_register(c.addr)->name;
    for (int k = 0; k < 2; k++) {
      const uint8_t strobes = kStrobes[pick++ % 15];
      char what[96];
      snprintf(what, sizeof(what), "%s with PSTRB %x", name.c_str(), strobes);
      regs.refuse(c.addr, c.value, what, strobes);
    }
    const uint32_t old = regs.expected(c.addr);
    regs.legal(c.addr, c.value, name + " with every strobe");
    regs.legal(c.addr, old, name + " restored");
  }
  if (env.hung) return;

  // Start commands with partial strobes
  for (uint8_t strobes : {0x0, 0x1, 0xE}) {
    const Quiet q = mark_quiet(env);
    char what[80];
    snprintf(what, sizeof(what), "CAR_CMD.ENTER with PSTRB %x", strobes);
    regs.refuse(reg::kCarCmd, reg::kCarEnter, what, strobes);
    expect_quiet(env, q, what);
  }
  for (uint8_t strobes : {0x0, 0x1, 0x2, 0x3, 0xE}) {
    const Quiet q = mark_quiet(env);
    char what[80];
    snprintf(what, sizeof(what), "MAINT_CMD.START with PSTRB %x", strobes);
    regs.refuse(reg::kMaintCmd, reg::kMaintStart | 1u | (3u << 4), what, strobes);
    expect_quiet(env, q, what);
  }
  regs.refuse(reg::kErrInj, kInjArm, "ERR_INJ.ARM with PSTRB 1", 0x1);

  // Clear with partial strobes
  regs.refuse(reg::kCntClear, 1, "CNT_CLEAR with PSTRB 1", 0x1);
  regs.refuse(reg::kCntClear, 1, "CNT_CLEAR with PSTRB e", 0xE);
  regs.refuse(reg::kIrqStatus, reg::kIrqErr | reg::kIrqMaintDone, "IRQ_STATUS with PSTRB 1", 0x1);
  regs.refuse(reg::kErrStatus, 3, "ERR_STATUS with PSTRB 1", 0x1);
  regs.refuse(reg::kErrCount, 0, "ERR_COUNT with PSTRB 3", 0x3);
  regs.refuse(reg::kErrCount, 0, "ERR_COUNT with PSTRB c", 0xC);
  if ((regs.expected(reg::kErrCount) >> 16) == 0 ||
      !(regs.expected(reg::kIrqStatus) & reg::kIrqErr) ||
      regs.expected(reg::kCntHits0 + reg::kCntStride * 4) == 0) {
    env.fault("the error log or the counters held nothing to clear, so no clear was checked");
  }

  // Read-only registers: the PSTRB rule and the read-only rule disagree on the response, so
  // only the registers are checked
  for (uint16_t addr : {reg::kId, reg::kStatus, reg::kErrLoc, reg::kCntHits0}) {
    const ApbOp op = transfer(env, true, addr, 0xFFFFFFFF, 0x1);
    env.note("observed: write with PSTRB 1 to read-only %s answers PSLVERR %d",
             find_register(addr)->name.c_str(), op.slverr);
    regs.compare("write with PSTRB 1 to read-only " + find_register(addr)->name);
  }

  // Clear with every strobe
  regs.legal(reg::kCntClear, 1, "CNT_CLEAR");
  expect_reg(env, reg::kCntHits0 + reg::kCntStride * 4, ~0u, 0, "CNT_HITS4 after CNT_CLEAR");
  const uint16_t occupancy3 = reg::kCntOccupancy0 + reg::kCntStride * 3;
  expect_reg(env, occupancy3, ~0u, regs.expected(occupancy3), "CNT_OCCUPANCY3 after CNT_CLEAR");
  regs.legal(reg::kIrqStatus, reg::kIrqErr, "IRQ_STATUS");
  expect_reg(env, reg::kIrqStatus, reg::kIrqErr, 0, "IRQ_STATUS.ERR after a write of one");
  regs.legal(reg::kErrStatus, 3, "ERR_STATUS");
  expect_reg(env, reg::kErrStatus, 3, 0, "ERR_STATUS after a write of ones");
  regs.legal(reg::kErrCount, 0, "ERR_COUNT");
  expect_reg(env, reg::kErrCount, ~0u, 0, "ERR_COUNT after a write");
  if (env.pins.irq_err) env.fault("o_irq_err high after IRQ_STATUS.ERR was cleared");
  regs.take();

  // Write empty partition masks
  env.note("partition masks");
  for (int n = 0; n < kParts; n++) {
    const uint16_t addr = static_cast<uint16_t>(reg::kPartMask0 + 4 * n);
    const std::string name = "PART_MASK" + std::to_string(n);
    regs.refuse(addr, 0, name + " of zero");
    regs.refuse(addr, 0xFFFF0000, name + " of zero with reserved bits set");
    regs.legal(addr, 1u << (n * 2 % 16), name + " of one way");
    regs.legal(addr, 0xFFFF, name + " restored");
  }

  // Write SCT_LIMIT above 4
  env.note("SC_CFG");
  for (uint32_t limit = 5; limit <= 7; limit++) {
    regs.refuse(reg::kScCfg, (limit * 9) | (limit << 8),
                "SC_CFG.SCT_LIMIT " + std::to_string(limit));
  }
  regs.legal(reg::kScCfg, 0, "SC_CFG.SCT_LIMIT 0, ALPHA 0");
  regs.legal(reg::kScCfg, 63u | (4u << 8), "SC_CFG.SCT_LIMIT 4, ALPHA 63");
  regs.legal(reg::kScCfg, 13u | (4u << 8), "SC_CFG restored");

  // Write CAR_CTRL out of range
  env.note("CAR_CTRL ranges");
  for (uint32_t ways : {0u, 17u, 24u, 31u}) {
    regs.refuse(reg::kCarCtrl, car_ctrl(static_cast<int>(ways), kExitFlush, 5),
                "CAR_CTRL.WAYS " + std::to_string(ways));
  }
  regs.refuse(reg::kCarCtrl, car_ctrl(4, 3, 2), "CAR_CTRL.EXIT 3");
  regs.legal(reg::kCarCtrl, car_ctrl(16, kExitDiscard, 7), "CAR_CTRL.WAYS 16, EXIT 2");
  regs.legal(reg::kCarCtrl, car_ctrl(1, kExitKeep, 0), "CAR_CTRL.WAYS 1, EXIT 0");

  // Start maintenance with illegal fields
  env.note("MAINT_CMD fields");
  for (uint32_t scope = 0; scope < 4; scope++) {
    const Quiet q = mark_quiet(env);
    const std::string what = "MAINT_CMD.START with OP 0, SCOPE " + std::to_string(scope);
    regs.refuse(reg::kMaintCmd, reg::kMaintStart | (scope << 4), what);
    expect_quiet(env, q, what);
  }
  regs.legal(reg::kMaintCmd, 2u << 4, "MAINT_CMD with OP 0 and no START");
  for (int slice = slices; slice < 4; slice++) {
    regs.legal(reg::kMaintSel, (static_cast<uint32_t>(slice) << 20) | (3u << 16) | (9u << 4),
               "MAINT_SEL.SLICE " + std::to_string(slice));
    for (uint32_t op = 1; op <= 3; op++) {
      const Quiet q = mark_quiet(env);
      char what[96];
      snprintf(what, sizeof(what), "set/way MAINT_CMD OP %u on slice %d of %d", op, slice, slices);
      regs.refuse(reg::kMaintCmd, reg::kMaintStart | op | (2u << 4), what);
      expect_quiet(env, q, what);
    }
  }

  // Run the legal neighbours to MAINT_DONE
  if (slices < 4) {
    const uint64_t start = env.cycle;
    env.model.pin(start);
    regs.legal(reg::kMaintCmd, reg::kMaintStart | 1u | (1u << 4),
               "partition clean with MAINT_SEL.SLICE 3");
    one_done(env, "partition clean with MAINT_SEL.SLICE 3", 100);
    env.model.unpin(start);
  }
  {
    regs.legal(reg::kMaintSel, (static_cast<uint32_t>(slices - 1) << 20) | (3u << 16) | (9u << 4),
               "MAINT_SEL.SLICE of the last slice");
    const uint64_t start = env.cycle;
    env.model.pin(start);
    regs.legal(reg::kMaintCmd, reg::kMaintStart | 3u | (2u << 4),
               "set/way clean-and-invalidate on the last slice");
    one_done(env, "set/way on the last slice", 100);
    env.model.unpin(start);
  }
  regs.take();

  // Configure the stash windows
  env.note("stash windows");
  for (int r = 0; r < 3; r++) {
    const uint16_t offset = static_cast<uint16_t>(reg::kStashStride * r);
    const uint16_t lo = static_cast<uint16_t>(reg::kStashBaseLo + offset);
    const uint16_t hi = static_cast<uint16_t>(reg::kStashBaseHi + offset);
    const uint16_t cfg = static_cast<uint16_t>(reg::kStashCfg + offset);
    const std::string name = "STASH" + std::to_string(r);
    const uint32_t x = 0x01000000u * static_cast<uint32_t>(r + 1);
    const uint32_t part = static_cast<uint32_t>(r + 4) << 28;
    auto field = [&](uint32_t buf, uint32_t hdr, uint32_t bufs) {
      return buf | (hdr << 4) | (bufs << 16) | part;
    };

    // Write header lines and buffer counts out of range
    regs.legal(lo, x + 0x800, name + "_BASE_LO 2 KiB aligned");
    for (uint32_t en : {0u, kStashEn}) {
      const std::string state = en ? " with EN" : " without EN";
      for (uint32_t hdr : {0u, 9u, 12u, 15u}) {
        regs.refuse(cfg, field(0, hdr, 4) | en,
                    name + "_CFG.HDR_LINES " + std::to_string(hdr) + state);
      }
      regs.refuse(cfg, field(0, 2, 0) | en, name + "_CFG.NUM_BUFS 0" + state);
    }

    // Enable at a base misaligned for the buffers
    for (uint32_t buf = 1; buf <= 3; buf++) {
      regs.refuse(cfg, field(buf, 8, 2) | kStashEn,
                  name + "_CFG.EN with " + std::to_string(2u << buf) +
                      " KiB buffers at a 2 KiB base");
    }
    regs.legal(cfg, field(0, 8, 2047) | kStashEn,
               name + "_CFG.EN with 2 KiB buffers, HDR_LINES 8, NUM_BUFS 2047");
    regs.legal(cfg, field(0, 1, 4) | kStashEn, name + "_CFG.EN with 2 KiB buffers");

    // Move the base of an enabled window
    regs.refuse(lo, x + 0x400, name + "_BASE_LO misaligning an enabled window");
    regs.refuse(lo, x + 0x840, name + "_BASE_LO misaligning an enabled window by one line");
    regs.legal(lo, x + 0x1000, name + "_BASE_LO of an enabled window, still aligned");
    regs.legal(hi, 0x5A, name + "_BASE_HI of an enabled window");
    regs.legal(hi, 0, name + "_BASE_HI restored");
    regs.refuse(cfg, field(3, 1, 4) | kStashEn,
                name + "_CFG.EN widening the buffers of an enabled window past its alignment");

    // Move the base of a disabled window
    regs.legal(cfg, field(3, 1, 4), name + "_CFG disabled with 16 KiB buffers at a 4 KiB base");
    regs.legal(lo, x + 0x400, name + "_BASE_LO misaligned while disabled");
    regs.refuse(cfg, field(0, 1, 4) | kStashEn, name + "_CFG.EN at a 1 KiB base");
    regs.legal(lo, x, name + "_BASE_LO 16 KiB aligned");
    regs.legal(cfg, field(3, 1, 2) | kStashEn, name + "_CFG.EN with 16 KiB buffers");
    regs.legal(cfg, field(3, 1, 2), name + "_CFG disabled");
  }

  // Check at the ports: a header write allocates in an enabled window's partition
  env.note("stash window effect at the ports");
  const uint32_t window_part = 4;
  const uint32_t port_part = 2;
  auto occupancy = [&](uint32_t part) {
    return env.apb_read(static_cast<uint16_t>(reg::kCntOccupancy0 + reg::kCntStride * part));
  };
  const uint32_t x = 0x01000000u;
  const uint32_t refused_cfg = 3u | (1u << 4) | (2u << 16) | (window_part << 28) | kStashEn;
  regs.legal(reg::kStashBaseLo, x + 0x2000, "STASH0_BASE_LO 8 KiB aligned while disabled");
  regs.refuse(reg::kStashCfg, refused_cfg, "STASH0_CFG.EN with 16 KiB buffers at an 8 KiB base");
  uint32_t before_window = occupancy(window_part);
  uint32_t before_port = occupancy(port_part);
  env.write(1, (x + 0x2000), 0, 4, kBurstIncr, -1, static_cast<uint8_t>(8 | port_part), true);
  if (!env.drain()) return;
  if (occupancy(window_part) != before_window || occupancy(port_part) != before_port + 1) {
    env.fault("a hinted write after a refused STASH0_CFG.EN did not allocate in its own partition");
  }
  regs.legal(reg::kStashBaseLo, x, "STASH0_BASE_LO 16 KiB aligned");
  regs.legal(reg::kStashCfg, refused_cfg, "STASH0_CFG.EN with 16 KiB buffers at a 16 KiB base");
  before_window = occupancy(window_part);
  before_port = occupancy(port_part);
  env.write(1, x + 0x4000, 0, 4, kBurstIncr, -1, static_cast<uint8_t>(8 | port_part), true);
  if (!env.drain()) return;
  if (occupancy(window_part) != before_window + 1 || occupancy(port_part) != before_port) {
    env.fault("a hinted header write into an enabled window did not allocate in its partition");
  }
  regs.legal(reg::kStashCfg, refused_cfg & ~kStashEn, "STASH0_CFG disabled");
  regs.take();

  // ERR_INJ has no stated illegal value: every field is accepted
  env.note("ERR_INJ");
  regs.legal(reg::kErrInjBits, 0x01FF011Fu, "ERR_INJ_BITS at the top of its fields");
  regs.legal(reg::kErrInj, kInjTag | kInjDouble | (3u << 2), "ERR_INJ fields without ARM");
  regs.legal(reg::kErrInj, kInjArm | (static_cast<uint32_t>(slices - 1) << 2),
             "ERR_INJ.ARM on the last slice");
  regs.legal(reg::kErrInj, 0, "ERR_INJ disarmed");
  if (slices < 4) {
    const ApbOp op = transfer(env, true, reg::kErrInj, kInjArm | (3u << 2));
    env.note("observed: ERR_INJ.ARM for slice 3 of %d answers PSLVERR %d, ERR_INJ reads %08x",
             slices, op.slverr, env.apb_read(reg::kErrInj));
    regs.legal(reg::kErrInj, 0, "ERR_INJ disarmed");
  }
  regs.legal(reg::kErrInjBits, 0, "ERR_INJ_BITS restored");
  regs.compare("after the ERR_INJ writes");

  clean_invalidate_all(env);
  regs.note_summary();
}

TestRegistrar reg_values("regs_legal_values", test_values);

// Seventeen lines of one set that share slice 0 with `to_log2` slices and fit in their slices
// with four, so that a second read of all of them misses only when the slice count has changed
std::vector<uint64_t> slice_probe(int to_log2, int set) {
  std::vector<uint64_t> lines;
  std::map<int, int> per_slice;
  for (uint64_t tag = 0x4000; lines.size() < 17 && tag < 0x8000; tag++) {
    const uint64_t line = (tag << 9) | static_cast<uint64_t>(set);
    if (slice_of(line, to_log2) != 0) continue;
    int& count = per_slice[slice_of(line, 2)];
    if (count == 12) continue;
    count++;
    lines.push_back(line);
  }
  return lines;
}

uint32_t slices_field(int slices_log2) {
  return static_cast<uint32_t>(slices_log2) << reg::kCtrlSlicesShift;
}

// STATUS must show IDLE and EMPTY as given; EMPTY may be left open with -1
bool expect_state(Env& env, bool idle, int empty, const std::string& what) {
  const uint32_t status = env.apb_read(reg::kStatus);
  const bool is_idle = (status & reg::kStatusIdle) != 0;
  const int is_empty = (status & reg::kStatusEmpty) != 0 ? 1 : 0;
  if (is_idle == idle && (empty < 0 || is_empty == empty)) return true;
  env.fault(what + ": STATUS " + hex32(status) + " does not set up the case (IDLE " +
            std::to_string(idle) + ", EMPTY " + std::to_string(empty) + " wanted)");
  return false;
}

// Cleans and invalidates the lines, one range each; the cache must then be empty
void empty_out(Env& env, const std::vector<uint64_t>& lines, const char* what) {
  flush_lines(env, lines, what);
  expect_reg(env, reg::kStatus, reg::kStatusEmpty, reg::kStatusEmpty, what);
}

// CTRL.SLICES changes with each condition broken alone
void test_slices(Env& env) {
  const int from = 2;
  const int to = env.seed % 2 == 1 ? 0 : 1;
  if (!bring_up(env, false, from)) return;
  RegisterCheck regs(env);
  regs.take();
  const auto probe = slice_probe(to, 100 + static_cast<int>(env.seed));
  env.note("slice count changes from %d to %d slices", 1 << from, 1 << to);

  // Change SLICES with ENABLE set
  regs.legal(reg::kCtrl, reg::kCtrlEnable | slices_field(from), "CTRL.ENABLE");
  expect_state(env, true, 1, "SLICES change with ENABLE set");
  regs.refuse(reg::kCtrl, slices_field(to) | reg::kCtrlPolicy | kCtrlProbePar,
              "SLICES change with ENABLE set");
  const uint64_t misses = reread(env, probe) + reread(env, probe) ;
  if (misses != probe.size()) {
    env.fault("lines of one set in four slices missed " + std::to_string(misses) +
              " times in two passes, so the refused slice count took effect");
  }
  empty_out(env, probe, "probe lines");
  regs.take();

  // Change SLICES writing ENABLE
  regs.legal(reg::kCtrl, slices_field(from), "CTRL.ENABLE cleared");
  expect_state(env, true, 1, "SLICES change written with ENABLE");
  regs.refuse(reg::kCtrl, reg::kCtrlEnable | slices_field(to), "SLICES change written with ENABLE");

  // Change SLICES with a line cached
  regs.legal(reg::kCtrl, reg::kCtrlEnable | slices_field(from), "CTRL.ENABLE");
  env.read(0, probe[0] * kLineBytes, 3, 4, kBurstIncr);
  if (!env.drain()) return;
  regs.legal(reg::kCtrl, slices_field(from), "CTRL.ENABLE cleared with a line cached");
  regs.take();
  expect_state(env, true, 0, "SLICES change with a line cached");
  regs.refuse(reg::kCtrl, slices_field(to), "SLICES change with a line cached");
  empty_out(env, {probe[0]}, "the cached line");
  regs.take();

  // Change SLICES with a read in flight. EMPTY drops too, because it counts lines on their way.
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  TxnPtr pending = env.read(2, 0x777700ULL * kLineBytes, 3, 4, kBurstIncr);
  while (!pending->accepted && !env.hung) env.step();
  env.run(4);
  if (expect_state(env, false, -1, "SLICES change with a read in flight")) {
    regs.refuse(reg::kCtrl, slices_field(to), "SLICES change with a read in flight", 0xF, false);
    expect_state(env, false, -1, "SLICES change with a read in flight (after)");
  }
  if (!env.drain()) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  regs.compare("SLICES change with a read in flight");

  // Change SLICES legally; the probe lines then share a slice
  expect_state(env, true, 1, "legal SLICES change");
  regs.legal(reg::kCtrl, slices_field(to), "SLICES change on a disabled, empty and idle block");
  regs.legal(reg::kCtrl, reg::kCtrlEnable | slices_field(to), "CTRL.ENABLE after the change");
  reread(env, probe);
  if (reread(env, probe) == 0) {
    env.fault("17 lines of one set in one slice all hit on a second pass, so the slice count "
              "did not change");
  }

  // Change the other fields under traffic
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 300;
  TrafficShape shape;
  shape.base = 0x5550000ULL * kLineBytes;
  shape.lines = 512;
  push_random(env, 6, shape);
  env.run(40);
  expect_state(env, false, 0, "POLICY change under traffic");
  regs.legal(reg::kCtrl, reg::kCtrlEnable | slices_field(to) | reg::kCtrlPolicy | kCtrlProbePar,
             "POLICY and PROBE_PAR change under traffic");
  if (!env.drain()) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;

  // Write SLICES 3 where a change is legal
  clean_invalidate_all(env);
  regs.legal(reg::kCtrl, slices_field(to), "CTRL.ENABLE cleared");
  regs.take();
  expect_state(env, true, 1, "SLICES 3");
  regs.refuse(reg::kCtrl, slices_field(3), "SLICES 3 on a disabled, empty and idle block");
  regs.legal(reg::kCtrl, slices_field(from), "SLICES change back");
  regs.legal(reg::kCtrl, reg::kCtrlEnable | slices_field(from), "CTRL.ENABLE");
  env.readback();
  clean_invalidate_all(env);
  regs.note_summary();
}

TestRegistrar reg_slices("regs_legal_slices", test_slices);

// Block with CAR set up and a window lengthened by dirty lines
struct CarSetup {
  int slices_log2 = 0;
  Window window;
};

bool car_bring_up(Env& env, RegisterCheck& regs, CarSetup& setup, int exit_mode) {
  setup.slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, setup.slices_log2)) return false;
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  setup.window = make_window(setup.slices_log2, 3, 0x40000000ULL + (env.seed << 24));
  regs.take();
  set_car(regs, setup.window, 3, exit_mode, 3);
  env.note("%d slices, a %llu KiB window at %010llx", 1 << setup.slices_log2,
           static_cast<unsigned long long>(setup.window.size / 1024),
           static_cast<unsigned long long>(setup.window.base));
  return true;
}

// Enters CAR with the state checks of an entry in progress; the window is live after it
bool checked_entry(Env& env, RegisterCheck& regs, const Window& w, bool check_busy) {
  const uint32_t busy = reg::kStatusCarBusy;
  regs.moving_state = true;
  const uint64_t start = start_entry(env, regs);
  if (check_busy) {
    env.note("entry in progress");
    refuse_inside(env, regs, busy, reg::kCarCtrl, car_ctrl(1, kExitKeep, 0),
                  "CAR_CTRL during entry");
    refuse_inside(env, regs, busy, reg::kCarCtrl, car_ctrl(0, kExitKeep, 0),
                  "CAR_CTRL.WAYS 0 during entry");
    refuse_inside(env, regs, busy, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER during entry");
    refuse_inside(env, regs, busy, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT during entry");
    refuse_inside(env, regs, busy, reg::kCarCmd, reg::kCarEnter | reg::kCarExit,
                  "CAR_CMD with both bits during entry");
  }
  if (!entry_done(env, w, start, "CAR entry")) return false;
  regs.compare("after the entry");
  regs.moving_state = false;
  regs.take();
  return true;
}

// CAR_CTRL and CAR_CMD while CAR is idle, entering, live and leaving by flush or discard;
// CAR_BASE is left to its own test
void test_car(Env& env) {
  const int exit_mode = env.seed % 2 == 1 ? kExitFlush : kExitDiscard;
  RegisterCheck regs(env);
  CarSetup setup;
  if (!car_bring_up(env, regs, setup, exit_mode)) return;
  const Window& w = setup.window;
  auto refused_command = [&](uint32_t value, const std::string& what) {
    const Quiet q = mark_quiet(env);
    regs.refuse(reg::kCarCmd, value, what);
    expect_quiet(env, q, what);
  };

  // Enter with the cache disabled
  env.note("commands with CAR idle");
  regs.legal(reg::kCtrl, slices_field(setup.slices_log2), "CTRL.ENABLE cleared");
  refused_command(reg::kCarEnter, "CAR_CMD.ENTER with the cache disabled");
  regs.legal(reg::kCtrl, reg::kCtrlEnable | slices_field(setup.slices_log2), "CTRL.ENABLE");

  // Enter at bases aligned to the window size but not to its power of two, or off by a line
  const std::vector<uint64_t> misaligned = {w.base + w.align / 2,
                                            w.base + (1ULL << 32) + w.align / 4,
                                            w.base + kLineBytes};
  for (uint64_t base : misaligned) {
    regs.legal(reg::kCarBaseLo, static_cast<uint32_t>(base), "CAR_BASE_LO misaligned");
    regs.legal(reg::kCarBaseHi, static_cast<uint32_t>(base >> 32), "CAR_BASE_HI misaligned");
    char what[96];
    snprintf(what, sizeof(what), "CAR_CMD.ENTER at base %010llx",
             static_cast<unsigned long long>(base));
    refused_command(reg::kCarEnter, what);
  }
  set_car(regs, w, 3, exit_mode, 3);

  // Exit, and write both bits, with CAR idle
  refused_command(reg::kCarExit, "CAR_CMD.EXIT with CAR idle");
  refused_command(reg::kCarEnter | reg::kCarExit, "CAR_CMD with both bits, CAR idle");

  // Write window lines to lengthen the entry
  write_lines(env, w.base / kLineBytes, 256);
  if (!env.drain()) return;
  regs.take();
  if (!checked_entry(env, regs, w, true)) return;

  // Write while live
  env.note("window live");
  regs.refuse(reg::kCarCtrl, car_ctrl(2, kExitDiscard, 1), "CAR_CTRL while live");
  regs.refuse(reg::kCarCtrl, car_ctrl(17, kExitFlush, 3), "CAR_CTRL.WAYS 17 while live");
  refused_command(reg::kCarEnter, "CAR_CMD.ENTER while live");
  refused_command(reg::kCarEnter | reg::kCarExit, "CAR_CMD with both bits while live");
  expect_live(env, w, "after refused commands while live");
  if (exit_mode == kExitFlush) env.write(3, w.base + 5 * kLineBytes, 3, 4, kBurstIncr);
  if (!env.drain()) return;
  regs.take();

  // Write during the exit
  const char* mode = exit_mode == kExitFlush ? "flush" : "discard";
  env.note("%s exit in progress", mode);
  const uint32_t busy = reg::kStatusCarBusy;
  regs.moving_state = true;
  const uint64_t start = env.cycle;
  env.model.pin(start);
  regs.legal(reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT while live");
  env.model.car_end(env.cycle);
  const std::string during = std::string(" during a ") + mode + " exit";
  refuse_inside(env, regs, busy, reg::kCarCtrl, car_ctrl(1, kExitKeep, 0), "CAR_CTRL" + during);
  refuse_inside(env, regs, busy, reg::kCarCtrl, car_ctrl(3, 3, 0), "CAR_CTRL.EXIT 3" + during);
  refuse_inside(env, regs, busy, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER" + during);
  refuse_inside(env, regs, busy, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT" + during);
  refuse_inside(env, regs, busy, reg::kCarCmd, reg::kCarEnter | reg::kCarExit,
                "CAR_CMD with both bits" + during);
  const uint64_t done = one_done(env, std::string(mode) + " exit", 200);
  if (!done) return;
  env.note("%s exit: done %llu cycles after EXIT", mode,
           static_cast<unsigned long long>(done - start));
  if (exit_mode == kExitFlush) {
    dram_check_between(env, w.lines(), start, done, "flush exit");
  } else {
    for (uint64_t line : w.lines()) env.model.set_line(line, env.ddr.read_line(line));
  }
  env.model.unpin(start);
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0,
             "STATUS after the exit");
  regs.compare(std::string("after the ") + mode + " exit");
  regs.moving_state = false;

  // Write CAR_CTRL once idle again
  regs.legal(reg::kCarCtrl, car_ctrl(16, kExitKeep, 7), "CAR_CTRL once CAR is idle again");
  env.readback();
  clean_invalidate_all(env);
  regs.note_summary();
}

TestRegistrar reg_car("regs_legal_car", test_car);

// One write in cycle 2 or 3 of a keep exit, chosen by the seed; cycle 1 cannot hold an APB
// access after the exit's own
void test_keep(Env& env) {
  struct Round {
    uint16_t addr;
    uint32_t value;
    int cycle;
    bool legal;
    const char* what;
  };
  const Round rounds[] = {
      {reg::kStatus, 0, 2, true, "STATUS read in cycle 2 of a keep exit"},
      {reg::kCarCtrl, car_ctrl(2, kExitFlush, 5), 2, false, "CAR_CTRL in cycle 2 of a keep exit"},
      {reg::kCarCtrl, car_ctrl(2, kExitFlush, 5), 3, true, "CAR_CTRL in cycle 3 of a keep exit"},
      {reg::kCarCmd, reg::kCarEnter, 2, false, "CAR_CMD.ENTER in cycle 2 of a keep exit"},
      {reg::kCarCmd, reg::kCarExit, 2, false, "CAR_CMD.EXIT in cycle 2 of a keep exit"},
      {reg::kCarCmd, reg::kCarEnter | reg::kCarExit, 2, false,
       "CAR_CMD with both bits in cycle 2 of a keep exit"},
      {reg::kCarCmd, reg::kCarEnter, 3, true, "CAR_CMD.ENTER in cycle 3 of a keep exit"},
  };
  const Round& round = rounds[(env.seed - 1) % 7];
  RegisterCheck regs(env);
  CarSetup setup;
  if (!car_bring_up(env, regs, setup, kExitKeep)) return;
  const Window& w = setup.window;
  env.note("%s", round.what);
  if (!checked_entry(env, regs, w, false)) return;

  // Exit in cycle 0 and transfer in the round's cycle
  const uint64_t pin = env.cycle;
  env.model.pin(pin);
  const ApbOp exit = transfer(env, true, reg::kCarCmd, reg::kCarExit);
  env.model.car_end(env.cycle);
  if (exit.slverr) env.fault(std::string(round.what) + ": legal keep EXIT answered PSLVERR");
  if (round.cycle == 3) env.step();
  const Quiet q{0, 0, env.ddr.reads, env.ddr.writes};
  const ApbOp op = transfer(env, round.addr != reg::kStatus, round.addr, round.value);
  const ApbOp after = transfer(env, false, reg::kStatus, 0);
  const bool entering = round.legal && round.addr == reg::kCarCmd;
  if (!entering) env.model.unpin(pin);
  if (op.t_done != exit.t_done + static_cast<uint64_t>(round.cycle)) {
    env.fault(std::string(round.what) +
              ": the transfer missed its cycle, so the case was not checked");
    return;
  }

  // Check STATUS in the busy cycles
  if (round.addr == reg::kStatus) {
    if ((op.rdata & (reg::kStatusCarBusy | reg::kStatusCarLive)) != reg::kStatusCarBusy) {
      env.fault(std::string(round.what) + ": STATUS reads " + hex32(op.rdata) +
                ", expected CAR_BUSY set and CAR_LIVE clear");
    }
    if (after.rdata & (reg::kStatusCarBusy | reg::kStatusCarLive)) {
      env.fault("STATUS reads " + hex32(after.rdata) +
                " in cycle 4 of a keep exit, expected CAR_BUSY and CAR_LIVE clear");
    }
    regs.compare(round.what);
  } else {
    (round.legal ? regs.accepted : regs.refusals)++;
  }
  if (round.addr != reg::kStatus && op.slverr == round.legal) {
    const char* outcome = round.legal ? ": legal write answered PSLVERR"
                                      : ": illegal write completed without PSLVERR";
    env.fault(std::string(round.what) + outcome);
  }

  // Check that CAR_CTRL holds only a legal value
  if (round.addr == reg::kCarCtrl) {
    const uint32_t old = regs.expected(reg::kCarCtrl);
    expect_reg(env, reg::kCarCtrl, ~0u, round.legal ? round.value : old, round.what);
    if (round.legal) {
      regs.legal(reg::kCarCtrl, old, "CAR_CTRL restored");
    } else {
      regs.compare(round.what);
    }
  }

  // Check the command's effect
  if (round.addr == reg::kCarCmd && !round.legal) {
    expect_quiet(env, q, round.what);
    expect_reg(env, reg::kStatus, reg::kStatusCarLive, 0, round.what);
    regs.compare(round.what);
  }
  if (entering) {
    if (!entry_done(env, w, pin, round.what)) return;
    regs.legal(reg::kCarCmd, reg::kCarExit, "keep CAR_CMD.EXIT");
    env.model.car_end(env.cycle);
    env.run(8);
  }
  regs.legal(reg::kCarCtrl, car_ctrl(1, kExitFlush, 0), "CAR_CTRL once CAR is idle");
  regs.note_summary();
}

TestRegistrar reg_keep("regs_legal_keep", test_keep);

// MAINT_CMD while a command runs
void test_maint(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  const int slices = 1 << slices_log2;
  if (!bring_up(env, true, slices_log2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  RegisterCheck regs(env);
  env.note("MAINT_CMD rules with %d slices", slices);

  // Write dirty lines so the clean runs long
  const uint64_t area = 0x2000000ULL;
  const int count = 600 * slices;
  write_lines(env, area, count);
  if (!env.drain()) return;
  std::vector<uint64_t> sample;
  for (int i = 0; i < count; i += count / 48) sample.push_back(area + static_cast<uint64_t>(i));
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 200;
  env.ddr.knobs.b_lat_min = env.ddr.knobs.b_lat_max = 200;
  regs.legal(reg::kMaintSel, 0, "MAINT_SEL");
  regs.take();

  // Start commands while a whole-cache clean runs
  env.note("commands while a clean runs");
  regs.moving_state = true;
  const uint64_t start = env.cycle;
  env.model.pin(start);
  regs.legal(reg::kMaintCmd, reg::kMaintStart | 1u | (3u << 4), "whole-cache clean");
  const uint32_t busy = reg::kStatusMaintBusy;
  struct Command {
    uint32_t op;
    uint32_t scope;
  };
  const Command refused[] = {{2, 3}, {3, 3}, {3, 1}, {2, 0}, {1, 2}, {1, 3}, {0, 3}, {0, 0}};
  for (const Command& c : refused) {
    char what[96];
    snprintf(what, sizeof(what), "MAINT_CMD.START OP %u SCOPE %u while a clean runs", c.op,
             c.scope);
    refuse_inside(env, regs, busy, reg::kMaintCmd, reg::kMaintStart | c.op | (c.scope << 4), what);
  }

  // Write the command registers without START
  if (inside(env, busy, "MAINT_CMD without START while a clean runs")) {
    regs.legal(reg::kMaintCmd, 2u | (3u << 4), "MAINT_CMD without START while a clean runs");
    regs.legal(reg::kMaintSel, 3u | (5u << 4), "MAINT_SEL while a clean runs");
    regs.legal(reg::kMaintStartLo, 0x1000, "MAINT_START_LO while a clean runs");
    inside(env, busy, "legal writes while a clean runs (after)");
  }
  const uint64_t done = one_done(env, "whole-cache clean", 3000);
  if (!done) return;
  env.note("whole-cache clean: done %llu cycles after START",
           static_cast<unsigned long long>(done - start));
  expect_reg(env, reg::kMaintCmd, reg::kMaintBusy, 0, "MAINT_CMD.BUSY after the clean");
  regs.compare("after the clean");
  regs.moving_state = false;

  // Check that the clean wrote the lines and kept them
  dram_check_between(env, sample, start, done, "whole-cache clean");
  env.model.unpin(start);
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  env.ddr.knobs.b_lat_min = env.ddr.knobs.b_lat_max = 0;
  if (reread(env, sample) != 0) {
    env.fault("lines missed after a clean, so a refused invalidate ran");
  }

  // Start a command once the clean is done
  regs.legal(reg::kMaintSel, 0, "MAINT_SEL of partition 0");
  regs.take();
  const uint64_t second = env.cycle;
  env.model.pin(second);
  regs.legal(reg::kMaintCmd, reg::kMaintStart | 2u | (1u << 4),
             "partition invalidate after the clean");
  one_done(env, "partition invalidate", 200);
  env.model.unpin(second);
  if (reread(env, sample) != sample.size()) {
    env.fault("lines hit after a partition invalidate of their partition");
  }

  env.readback();
  clean_invalidate_all(env);
  regs.note_summary();
}

TestRegistrar reg_maint("regs_legal_maint", test_maint);

// Whether one engine's command refuses the other's is not specified: report what the block does
void test_engines(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  RegisterCheck regs(env);
  regs.take();
  const Window w = make_window(slices_log2, 1, 0x60000000ULL);
  set_car(regs, w, 1, kExitKeep, 6);
  const bool enter_during_clean = env.seed % 2 == 1;
  write_lines(env, 0x2000000ULL, 400 << slices_log2);
  if (!env.drain()) return;

  // Start one engine and write the other's command
  const uint64_t pin = env.cycle;
  env.model.pin(pin);
  if (enter_during_clean) {
    regs.legal(reg::kMaintCmd, reg::kMaintStart | 1u | (3u << 4), "whole-cache clean");
    if (inside(env, reg::kStatusMaintBusy, "CAR_CMD.ENTER while a clean runs")) {
      const ApbOp op = transfer(env, true, reg::kCarCmd, reg::kCarEnter);
      env.note("observed: CAR_CMD.ENTER while a clean runs answers PSLVERR %d, STATUS then %08x",
               op.slverr, env.apb_read(reg::kStatus));
    }
  } else {
    regs.legal(reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER");
    if (inside(env, reg::kStatusCarBusy, "MAINT_CMD.START during a CAR entry")) {
      const ApbOp op = transfer(env, true, reg::kMaintCmd, reg::kMaintStart | 1u | (3u << 4));
      env.note("observed: MAINT_CMD.START during a CAR entry answers PSLVERR %d, STATUS then %08x",
               op.slverr, env.apb_read(reg::kStatus));
    }
  }

  // Let both finish, then leave CAR if it went live
  const int dones = settle(env);
  env.model.unpin(pin);
  const bool live = (env.apb_read(reg::kStatus) & reg::kStatusCarLive) != 0;
  env.note("observed: %d MAINT_DONE, window %s", dones, live ? "live" : "not live");
  if (live) {
    const LineData zero{};
    for (uint64_t line : w.lines()) env.model.set_line(line, zero);
    must_write(env, reg::kCarCmd, reg::kCarExit, "keep CAR_CMD.EXIT");
    env.model.car_end(env.cycle);
    env.run(8);
  } else if (!enter_during_clean) {
    env.fault("a legal CAR entry did not go live");
  }
  env.readback();
  clean_invalidate_all(env);
}

TestRegistrar reg_engines("regs_legal_engines", test_engines);

}  // namespace
