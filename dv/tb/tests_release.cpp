// Release requirement tests

#include <algorithm>
#include <array>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kSets = 512;
constexpr uint64_t kAddrTop = 1ULL << 40;
// PA[32] as a bit of the line address
constexpr int kLineHiShift = 26;

bool check_counters(Env& env, const Counters& want, const std::string& when) {
  const Counters got = read_counters(env);
  bool ok = true;
  static const char* const kNames[] = {"CNT_OCCUPANCY", "CNT_MISSES", "CNT_HITS"};
  for (int p = 0; p < kParts; p++) {
    const int64_t pairs[3][2] = {{got.occupancy[p], want.occupancy[p]},
                                 {got.misses[p], want.misses[p]},
                                 {got.hits[p], want.hits[p]}};
    for (int k = 0; k < 3; k++) {
      if (pairs[k][0] == pairs[k][1]) continue;
      char buf[240];
      snprintf(buf, sizeof(buf), "%s: %s%d reads %lld, expected %lld", when.c_str(), kNames[k], p,
               static_cast<long long>(pairs[k][0]), static_cast<long long>(pairs[k][1]));
      env.fault(buf);
      ok = false;
    }
  }
  return ok;
}

// Memory reads and writes of one line since a mark
struct Traffic {
  uint64_t reads = 0;
  size_t log = 0;
};

Traffic mark(const Env& env, uint64_t line) {
  Traffic t;
  t.reads = reads_of(env, line);
  t.log = env.ddr.write_log.size();
  return t;
}

void expect_traffic(Env& env, uint64_t line, const Traffic& from, uint64_t reads, int writes,
                    const std::string& what) {
  const uint64_t got_reads = reads_of(env, line) - from.reads;
  const int got_writes = writes_of(env, line, from.log);
  if (got_reads == reads && got_writes == writes) return;
  char buf[300];
  snprintf(buf, sizeof(buf), "%s: line %09llx had %llu memory reads and %d writes, expected %llu and %d",
           what.c_str(), static_cast<unsigned long long>(line),
           static_cast<unsigned long long>(got_reads), got_writes,
           static_cast<unsigned long long>(reads), writes);
  env.fault(buf);
}

// One 16-byte beat with every strobe set: a partial write of its line
TxnPtr beat_write(Env& env, int port, uint64_t line, int beat, uint8_t user) {
  return env.write(port, line * kLineBytes + 16ULL * static_cast<uint64_t>(beat), 0, 4, kBurstIncr,
                   -1, user, true);
}

bool alone(Env& env, const TxnPtr& t) { return env.wait_done(t) && env.drain(); }

std::string hex(uint64_t value) {
  char buf[24];
  snprintf(buf, sizeof(buf), "%010llx", static_cast<unsigned long long>(value));
  return buf;
}

// Addresses with PA[39:32] set: hits, misses, hashing, maintenance ranges and the error log
void test_high_address(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  const uint64_t prefixes[] = {0x01, 0x80, 0xFF, 0x5A};

  // Pick eight low lines and four high aliases of each
  std::vector<uint64_t> lines;
  for (int i = 0; i < 8; i++) {
    const uint64_t low = 0x400 + 65 * static_cast<uint64_t>(i);
    lines.push_back(low);
    for (uint64_t prefix : prefixes) lines.push_back(low | (prefix << kLineHiShift));
  }
  const int count = static_cast<int>(lines.size());
  env.note("%d lines: 8 below 4 GiB and 4 aliases of each above it", count);

  // Write every line whole
  std::vector<Traffic> before;
  for (uint64_t line : lines) before.push_back(mark(env, line));
  for (int i = 0; i < count; i++) env.write(i % kNumPorts, lines[i] * kLineBytes, 3, 4, kBurstIncr);
  if (!env.drain()) return;
  for (int i = 0; i < count; i++) expect_traffic(env, lines[i], before[i], 0, 0, "full-line write");

  // Read every line back
  for (int i = 0; i < count; i++) env.read((i + 2) % kNumPorts, lines[i] * kLineBytes, 3, 4, kBurstIncr);
  if (!env.drain()) return;
  for (int i = 0; i < count; i++) expect_traffic(env, lines[i], before[i], 0, 0, "read after write");
  Counters want;
  want.occupancy[0] = count;
  want.misses[0] = count;
  want.hits[0] = count;
  if (!check_counters(env, want, "after the writes and reads")) return;

  // Clean and invalidate the 0x80 block
  env.note("range clean-and-invalidate of 0x80_0001_0000 to 0x80_0001_ffff");
  for (int i = 0; i < count; i++) before[i] = mark(env, lines[i]);
  MaintOp range;
  range.op = kOpCleanInval;
  range.scope = kScopeRange;
  range.first = (0x80ULL << 32) | 0x10000;
  range.last = (0x80ULL << 32) | 0x1FFFF;
  if (!maint_run(env, range, "high range clean-and-invalidate").second) return;
  int in_range = 0;
  for (int i = 0; i < count; i++) {
    const bool inside = (lines[i] >> kLineHiShift) == 0x80;
    in_range += inside;
    expect_traffic(env, lines[i], before[i], 0, inside ? 1 : 0, "high range clean-and-invalidate");
  }
  want.occupancy[0] = count - in_range;
  if (!check_counters(env, want, "after the high range clean-and-invalidate")) return;
  std::vector<uint64_t> cleaned;
  for (uint64_t line : lines) {
    if ((line >> kLineHiShift) == 0x80) cleaned.push_back(line);
  }
  dram_check_now(env, cleaned, "line above 4 GiB after its range clean-and-invalidate");

  // Read everything again
  for (int i = 0; i < count; i++) before[i] = mark(env, lines[i]);
  for (int i = 0; i < count; i++) env.read(i % kNumPorts, lines[i] * kLineBytes, 3, 4, kBurstIncr);
  if (!env.drain()) return;
  for (int i = 0; i < count; i++) {
    const bool inside = (lines[i] >> kLineHiShift) == 0x80;
    expect_traffic(env, lines[i], before[i], inside ? 1 : 0, 0, "read after the range command");
  }
  want.occupancy[0] = count;
  want.misses[0] += in_range;
  want.hits[0] += count - in_range;
  if (!check_counters(env, want, "after reading every line again")) return;

  // Fail a fill near the top
  const uint64_t bad = line_in(slices_log2, 3, 301, 0x1FFFF00ULL);
  env.note("memory read error on line %09llx", static_cast<unsigned long long>(bad));
  env.ddr.set_error(bad, true, env.cycle);
  TxnPtr t = env.read(1, bad * kLineBytes, 3, 4, kBurstIncr);
  t->expect_resp = kRespSlverr;
  if (!env.drain()) return;
  env.ddr.set_error(bad, false, env.cycle);
  const ErrLog log = read_err_log(env);
  if (!log.valid() || log.overflow() || log.kind() != kKindMemRead ||
      log.slice() != slice_of(bad, slices_log2) || log.set() != static_cast<int>(bad % kSets) ||
      log.way() != 0 || log.syndrome() != 2 || log.addr != bad * kLineBytes) {
    env.fault("memory read error above 4 GiB logged as " + describe(log) + ", expected line " +
              hex(bad * kLineBytes));
  }
  clear_err_log(env);

  // Run bursts below 2^40
  TrafficShape top;
  top.base = kAddrTop - 0x10000;
  top.lines = 1024;
  top.conflict_sets = 0;
  push_random(env, 30, top);
  if (!env.drain()) return;
  env.readback();
}

// Reset values of every register, as the register table gives them
struct ResetValue {
  uint16_t addr;
  uint32_t value;
  const char* name;
};

std::vector<ResetValue> reset_values() {
  std::vector<ResetValue> list = {
      {reg::kId, 0x50544C43, "ID"},
      {reg::kVersion, 0x00010000, "VERSION"},
      {reg::kCtrl, 2u << 1, "CTRL"},
      {reg::kScCfg, 13u | (4u << 8), "SC_CFG"},
      {reg::kIrqStatus, 0, "IRQ_STATUS"},
      {reg::kIrqEnable, 0, "IRQ_ENABLE"},
      {reg::kCarCtrl, 1, "CAR_CTRL"},
      {reg::kCarBaseLo, 0, "CAR_BASE_LO"},
      {reg::kCarBaseHi, 0, "CAR_BASE_HI"},
      {reg::kCarCmd, 0, "CAR_CMD"},
      {reg::kMaintCmd, 0, "MAINT_CMD"},
      {reg::kMaintStartLo, 0, "MAINT_START_LO"},
      {reg::kMaintStartHi, 0, "MAINT_START_HI"},
      {reg::kMaintEndLo, 0, "MAINT_END_LO"},
      {reg::kMaintEndHi, 0, "MAINT_END_HI"},
      {reg::kMaintSel, 0, "MAINT_SEL"},
      {reg::kErrStatus, 0, "ERR_STATUS"},
      {reg::kErrLoc, 0, "ERR_LOC"},
      {reg::kErrAddrLo, 0, "ERR_ADDR_LO"},
      {reg::kErrAddrHi, 0, "ERR_ADDR_HI"},
      {reg::kErrCount, 0, "ERR_COUNT"},
      {reg::kErrInj, 0, "ERR_INJ"},
      {reg::kErrInjBits, 0, "ERR_INJ_BITS"},
      {reg::kCntRetInserts, 0, "CNT_RET_INSERTS"},
      {reg::kCntRetHits, 0, "CNT_RET_HITS"},
  };
  static const char* const kMaskNames[] = {"PART_MASK0", "PART_MASK1", "PART_MASK2", "PART_MASK3",
                                           "PART_MASK4", "PART_MASK5", "PART_MASK6", "PART_MASK7"};
  for (int n = 0; n < kParts; n++) {
    list.push_back({static_cast<uint16_t>(reg::kPartMask0 + 4 * n), 0xFFFF, kMaskNames[n]});
  }
  static const char* const kStashNames[3][3] = {
      {"STASH0_BASE_LO", "STASH0_BASE_HI", "STASH0_CFG"},
      {"STASH1_BASE_LO", "STASH1_BASE_HI", "STASH1_CFG"},
      {"STASH2_BASE_LO", "STASH2_BASE_HI", "STASH2_CFG"}};
  for (int r = 0; r < 3; r++) {
    const uint16_t offset = static_cast<uint16_t>(reg::kStashStride * r);
    list.push_back({static_cast<uint16_t>(reg::kStashBaseLo + offset), 0, kStashNames[r][0]});
    list.push_back({static_cast<uint16_t>(reg::kStashBaseHi + offset), 0, kStashNames[r][1]});
    list.push_back({static_cast<uint16_t>(reg::kStashCfg + offset), (1u << 4) | (1u << 16),
                    kStashNames[r][2]});
  }
  static const char* const kCntNames[kParts][3] = {
      {"CNT_OCCUPANCY0", "CNT_MISSES0", "CNT_HITS0"}, {"CNT_OCCUPANCY1", "CNT_MISSES1", "CNT_HITS1"},
      {"CNT_OCCUPANCY2", "CNT_MISSES2", "CNT_HITS2"}, {"CNT_OCCUPANCY3", "CNT_MISSES3", "CNT_HITS3"},
      {"CNT_OCCUPANCY4", "CNT_MISSES4", "CNT_HITS4"}, {"CNT_OCCUPANCY5", "CNT_MISSES5", "CNT_HITS5"},
      {"CNT_OCCUPANCY6", "CNT_MISSES6", "CNT_HITS6"}, {"CNT_OCCUPANCY7", "CNT_MISSES7", "CNT_HITS7"}};
  for (int p = 0; p < kParts; p++) {
    const uint16_t offset = static_cast<uint16_t>(reg::kCntStride * p);
    list.push_back({static_cast<uint16_t>(reg::kCntOccupancy0 + offset), 0, kCntNames[p][0]});
    list.push_back({static_cast<uint16_t>(reg::kCntMisses0 + offset), 0, kCntNames[p][1]});
    list.push_back({static_cast<uint16_t>(reg::kCntHits0 + offset), 0, kCntNames[p][2]});
  }
  return list;
}

// Every register moved off its reset value, CAR live (seed 2), an error logged, both
// interrupt bits set and a command running, then a reset under five-port traffic, or during
// a CAR entry (seed 3). Every register must read its reset value from the first cycle after
// the reset, the cache must be empty, disabled and unlocked, and the block must work again.
void test_reset_registers(Env& env) {
  const bool mem_ready_after = env.seed != 2;
  const bool car = env.seed == 2;
  const bool reset_in_entry = env.seed == 3;
  if (!bring_up(env, true, 1)) return;
  const uint64_t car_base = 0x310000000ULL;
  const uint64_t car_bytes = 2ULL * 2 * kWay;

  // Change the plain registers
  must_write(env, reg::kScCfg, 40u | (2u << 8), "SC_CFG");
  must_write(env, reg::kIrqEnable, reg::kIrqErr | reg::kIrqMaintDone, "IRQ_ENABLE");
  for (int n = 0; n < kParts; n++) set_mask(env, n, 0x8001u ^ (static_cast<uint32_t>(n + 1) << 4));
  write_addr(env, reg::kMaintStartLo, 0x1234567840ULL, "MAINT_START");
  write_addr(env, reg::kMaintEndLo, 0x23456789C0ULL, "MAINT_END");
  must_write(env, reg::kMaintSel, 5u | (77u << 4) | (9u << 16) | (1u << 20), "MAINT_SEL");
  for (int r = 0; r < 3; r++) {
    const uint16_t offset = static_cast<uint16_t>(reg::kStashStride * r);
    write_addr(env, reg::kStashBaseLo + offset, 0x240000000ULL + 0x100000ULL * static_cast<uint64_t>(r),
               "STASHr_BASE");
    must_write(env, reg::kStashCfg + offset,
               3u | (4u << 4) | (8u << 16) | (static_cast<uint32_t>(r + 1) << 28) | (1u << 31),
               "STASHr_CFG");
  }
  must_write(env, reg::kErrInjBits, 5u | (9u << 16), "ERR_INJ_BITS");

  // Enter CAR (seed 2)
  must_write(env, reg::kCarCtrl, 2u | (1u << 8) | (5u << 12), "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, car_base, "CAR_BASE");
  std::vector<uint64_t> window;
  for (uint64_t a = car_base; a < car_base + car_bytes; a += kLineBytes) window.push_back(a / kLineBytes);
  if (car) {
    const uint64_t enter = env.cycle;
    env.model.pin(enter);
    if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return;
    if (!maint_wait(env, "CAR entry")) return;
    env.model.unpin(enter);
    const LineData zero{};
    for (uint64_t line : window) env.model.set_line(line, zero);
    env.model.car_live(car_base, car_bytes, env.cycle);
  }

  // Log a memory read error
  const uint64_t bad = 0x1357900ULL;
  env.ddr.set_error(bad, true, env.cycle);
  TxnPtr failed = env.read(0, bad * kLineBytes, 3, 4, kBurstIncr);
  failed->expect_resp = kRespSlverr;
  if (!env.drain()) return;
  env.ddr.set_error(bad, false, env.cycle);

  // Set MAINT_DONE by a one-line clean
  MaintOp clean;
  clean.op = kOpClean;
  clean.scope = kScopeRange;
  clean.first = clean.last = bad * kLineBytes;
  const uint64_t clean_start = maint_begin(env, clean);
  while (!env.hung && !(env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone)) env.run(32);
  env.model.unpin(clean_start);
  must_write(env, reg::kCtrl, 0x3Bu, "CTRL with policy, retention and parallel probes");

  // Arm an injection that never fires
  if (!env.apb_write(reg::kErrInj, kInjArm | kInjDouble | (3u << 2))) {
    env.note("ERR_INJ armed for a disabled slice was refused; its reset is checked at zero anyway");
  }
  env.note("registers set: CTRL %08x, ERR_STATUS %08x, IRQ_STATUS %08x, STATUS %08x, ERR_INJ %08x",
           env.apb_read(reg::kCtrl), env.apb_read(reg::kErrStatus), env.apb_read(reg::kIrqStatus),
           env.apb_read(reg::kStatus), env.apb_read(reg::kErrInj));

  // Reset under traffic
  TrafficShape outside;
  outside.base = 0x40000000;
  outside.lines = 512;
  outside.conflict_sets = 8;
  TrafficShape inside;
  inside.pool = window;
  push_random(env, 20, outside);
  push_random(env, 10, inside);
  env.run(400);
  if (reset_in_entry) {
    if (!env.drain()) return;
    if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return;
    env.run(1000 + env.rng() % 2000);
    expect_reg(env, reg::kStatus, reg::kStatusCarBusy, reg::kStatusCarBusy, "STATUS.CAR_BUSY before the reset");
  } else {
    MaintOp invalidate;
    invalidate.op = kOpCleanInval;
    maint_begin(env, invalidate);
    env.run(150 + env.rng() % 200);
  }
  env.set_mem_ready(mem_ready_after);
  env.note("reset under traffic, memory %s afterwards", mem_ready_after ? "ready" : "not ready");
  env.reset(3);

  // Read every register at once
  const uint64_t release = env.cycle;
  bool err = false;
  const uint32_t id = env.apb_read(reg::kId, &err);
  if (id != 0x50544C43 || err) {
    char buf[120];
    snprintf(buf, sizeof(buf), "ID read in the first cycle after reset: %08x, PSLVERR %d", id, err);
    env.fault(buf);
  }
  for (const ResetValue& r : reset_values()) {
    const uint32_t got = env.apb_read(r.addr, &err);
    if (got == r.value && !err) continue;
    char buf[200];
    snprintf(buf, sizeof(buf), "%s reads %08x (PSLVERR %d) %llu cycles after a mid-traffic reset, expected %08x",
             r.name, got, err, static_cast<unsigned long long>(env.cycle - release), r.value);
    env.fault(buf);
  }
  const uint32_t early = env.apb_read(reg::kStatus);
  const uint32_t busy = reg::kStatusInitDone | reg::kStatusCarLive | reg::kStatusCarBusy |
                        reg::kStatusMaintBusy;
  if (early & busy) {
    char buf[120];
    snprintf(buf, sizeof(buf), "STATUS reads %08x %llu cycles after reset", early,
             static_cast<unsigned long long>(env.cycle - release));
    env.fault(buf);
  }
  if (env.pins.irq_err || env.pins.irq_maint) env.fault("an interrupt output is high after reset");

  // Write a register during initialization
  must_write(env, static_cast<uint16_t>(reg::kPartMask0 + 28), 0x0003, "PART_MASK7 during initialization");
  expect_reg(env, static_cast<uint16_t>(reg::kPartMask0 + 28), 0xFFFFFFFF, 0x0003, "PART_MASK7");
  set_mask(env, 7, 0xFFFF);
  env.note("%llu register reads done %llu cycles after reset",
           static_cast<unsigned long long>(reset_values().size() + 2),
           static_cast<unsigned long long>(env.cycle - release));
  if (!env.wait_init()) return;
  const uint32_t want = reg::kStatusInitDone | (mem_ready_after ? reg::kStatusMemReady : 0) |
                        reg::kStatusIdle | reg::kStatusEmpty;
  expect_reg(env, reg::kStatus, 0x7F, want, "STATUS after initialization");

  // Read the old window
  std::set<uint64_t> picked;
  while (picked.size() < 16) picked.insert(window[env.rng() % window.size()]);
  const std::vector<uint64_t> sample(picked.begin(), picked.end());
  if (!mem_ready_after) {
    for (uint64_t line : sample) {
      TxnPtr t = env.read(static_cast<int>(line % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr);
      t->expect_resp = kRespSlverr;
    }
    if (!env.drain()) return;
    env.set_mem_ready(true);
    env.run(10);
  }
  std::vector<uint64_t> before;
  for (uint64_t line : sample) before.push_back(reads_of(env, line));
  for (size_t i = 0; i < sample.size(); i++) {
    env.read(static_cast<int>(i % kNumPorts), sample[i] * kLineBytes, 3, 4, kBurstIncr);
    if (!env.drain()) return;
  }
  for (size_t i = 0; i < sample.size(); i++) {
    if (reads_of(env, sample[i]) - before[i] == 1) continue;
    env.fault("line " + hex(sample[i] * kLineBytes) +
              " of the old CAR window was not fetched from memory after reset");
  }
  Counters empty;
  check_counters(env, empty, "after reads with the cache disabled after reset");

  // Check way 0 is unlocked
  env.configure(true, 2);
  set_mask(env, 1, 0x0001);
  const uint64_t way0 = 0x4567800;
  const Traffic way0_mark = mark(env, way0);
  for (int i = 0; i < 2; i++) {
    if (!alone(env, env.read(i, way0 * kLineBytes, 3, 4, kBurstIncr, -1, 1))) return;
  }
  expect_traffic(env, way0, way0_mark, 1, 0, "two reads through a mask of way 0 after reset");
  set_mask(env, 1, 0xFFFF);
  push_random(env, 20, outside);
  env.drain();
}

// Stash windows

struct Window {
  uint64_t base = 0;
  uint64_t buf = 0;
  int size_code = 0;
  int hdr = 1;
  int bufs = 1;
  int part = 0;
  bool enabled = false;
  uint64_t first() const { return base / kLineBytes; }
  uint64_t buffer(int b) const { return (base + buf * static_cast<uint64_t>(b)) / kLineBytes; }
  uint64_t end() const { return buffer(bufs); }
};

void program_window(Env& env, int r, const Window& w) {
  const uint16_t offset = static_cast<uint16_t>(reg::kStashStride * r);
  must_write(env, reg::kStashCfg + offset, (1u << 4) | (1u << 16), "STASHr_CFG off");
  write_addr(env, reg::kStashBaseLo + offset, w.base, "STASHr_BASE");
  const uint32_t cfg = static_cast<uint32_t>(w.size_code) | (static_cast<uint32_t>(w.hdr) << 4) |
                       (static_cast<uint32_t>(w.bufs) << 16) | (static_cast<uint32_t>(w.part) << 28) |
                       (w.enabled ? 1u << 31 : 0);
  must_write(env, reg::kStashCfg + offset, cfg, "STASHr_CFG");
  env.note("radio %d window %s: %d buffers of %llu bytes, %d header lines, partition %d%s", r,
           hex(w.base).c_str(), w.bufs, static_cast<unsigned long long>(w.buf), w.hdr, w.part,
           w.enabled ? "" : ", disabled");
}

// CAR window

struct CarSpan {
  uint64_t base = 0;
  uint64_t size = 0;
  uint64_t align = 0;
  uint64_t first() const { return base / kLineBytes; }
  uint64_t end() const { return (base + size) / kLineBytes; }
};

// A CAR window of 3 ways in four slices or 5 ways in two slices (each base aligned to
// 512 KiB, not to its size), or of all 16 ways in one slice: the alignment rule, the window's first and last lines against
// the lines just outside, no memory traffic before memory-ready, the no-allocate path when a
// mask holds only locked ways, and a keep exit that unlocks the ways at once
void test_car_edges(Env& env) {
  const bool all_ways = env.seed == 2;
  const int slices_log2 = all_ways ? 0 : env.seed == 3 ? 1 : 2;
  const int ways = all_ways ? 16 : env.seed == 3 ? 5 : 3;
  const int part = 4;
  if (!bring_up(env, true, slices_log2, false)) return;
  CarSpan w;
  w.size = static_cast<uint64_t>(ways) * (1ULL << slices_log2) * kWay;
  w.align = 1;
  while (w.align < w.size) w.align <<= 1;
  w.base = 0x40000000ULL + w.align;
  const uint64_t lines = w.size / kLineBytes;
  env.note("%d ways in %d slices: window %s of %llu KiB, aligned to %llu KiB", ways, 1 << slices_log2,
           hex(w.base).c_str(), static_cast<unsigned long long>(w.size / 1024),
           static_cast<unsigned long long>(w.align / 1024));

  // Try half the alignment
  must_write(env, reg::kCarCtrl, static_cast<uint32_t>(ways) | (static_cast<uint32_t>(part) << 12),
             "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, w.base + w.align / 2, "CAR_BASE at half the alignment");
  must_refuse(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER with the base at half the alignment");
  write_addr(env, reg::kCarBaseLo, w.base, "CAR_BASE");
  const uint64_t enter = env.cycle;
  env.model.pin(enter);
  if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return;
  const uint64_t live = maint_wait(env, "CAR entry");
  env.model.unpin(enter);
  if (!live) return;
  env.note("window live %llu cycles after CAR_CMD.ENTER", static_cast<unsigned long long>(live - enter));
  const LineData zero{};
  for (uint64_t line = w.first(); line < w.end(); line++) env.model.set_line(line, zero);
  env.model.car_live(w.base, w.size, env.cycle);
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, reg::kStatusCarLive,
             "STATUS after CAR entry");
  Counters want;
  want.occupancy[part] = static_cast<int64_t>(lines);
  if (!check_counters(env, want, "after CAR entry")) return;

  // Access the edge lines
  struct Edge {
    uint64_t line;
    bool inside;
    const char* name;
  };
  std::vector<Edge> edges = {{w.first(), true, "first window line"},
                             {w.end() - 1, true, "last window line"},
                             {w.first() - 1, false, "line below the window"},
                             {w.end(), false, "line past the window"}};
  if (w.size != w.align) {
    edges.push_back({(w.base + w.align) / kLineBytes - 1, false, "last line of the aligned block"});
  }
  for (const Edge& e : edges) {
    for (int write = 0; write < 2; write++) {
      TxnPtr t = write ? beat_write(env, 1 + write, e.line, 3, 0)
                       : env.read(write, e.line * kLineBytes, 3, 4, kBurstIncr);
      t->expect_resp = e.inside ? kRespOkay : kRespSlverr;
      if (!alone(env, t)) return;
    }
  }

  // Stash into the window before memory-ready: header and payload lines hit in place
  Window stash;
  stash.base = w.base;
  stash.size_code = 0;
  stash.buf = 2048;
  stash.hdr = 1;
  stash.bufs = 16;
  stash.part = 5;
  stash.enabled = true;
  program_window(env, 0, stash);
  for (int b = 0; b < stash.bufs; b++) {
    beat_write(env, 1, stash.buffer(b), b % 4, 8);
    env.write(1, (stash.buffer(b) + 1 + static_cast<uint64_t>(b)) * kLineBytes, 3, 4, kBurstIncr, -1, 8, b % 2 == 0);
  }
  if (!env.drain()) return;
  must_write(env, reg::kStashCfg, (1u << 4) | (1u << 16), "STASH0_CFG off");
  if (env.ddr.reads || env.ddr.writes) env.fault("stash writes into the live window reached memory before memory-ready");

  // Run bursts over the window
  TrafficShape inside;
  for (int i = 0; i < 256; i++) inside.pool.push_back(w.first() + env.rng() % lines);
  inside.pool.push_back(w.first());
  inside.pool.push_back(w.end() - 1);
  inside.random_part = true;
  push_random(env, 20, inside);
  if (!env.drain()) return;
  if (env.ddr.reads || env.ddr.writes) {
    env.fault("memory traffic before memory-ready: " + std::to_string(env.ddr.reads) + " reads, " +
              std::to_string(env.ddr.writes) + " writes");
  }
  Counters held = read_counters(env);
  if (held.occupancy[part] != static_cast<int64_t>(lines)) {
    env.fault("CNT_OCCUPANCY of the CAR partition changed under window traffic: " +
              std::to_string(held.occupancy[part]));
  }

  // Raise memory-ready
  env.set_mem_ready(true);
  env.run(10);
  std::vector<Traffic> window_marks;
  for (uint64_t line : inside.pool) window_marks.push_back(mark(env, line));
  push_random(env, 10, inside);
  if (!env.drain()) return;
  for (size_t i = 0; i < inside.pool.size(); i++) {
    if (reads_of(env, inside.pool[i]) != window_marks[i].reads ||
        writes_of(env, inside.pool[i], window_marks[i].log) != 0) {
      env.fault("window line " + hex(inside.pool[i] * kLineBytes) + " caused memory traffic with memory ready");
      break;
    }
  }

  // Read through locked ways only
  must_write(env, reg::kCntClear, 1, "CNT_CLEAR");
  const int locked_part = 6;
  set_mask(env, locked_part, (1u << ways) - 1);
  const uint64_t fresh = line_in(slices_log2, 0, 77, 0x9000);
  const uint64_t fresh_write = line_in(slices_log2, 0, 78, 0x9000);
  const Traffic read_mark = mark(env, fresh);
  const Traffic write_mark = mark(env, fresh_write);
  for (int i = 0; i < 2; i++) {
    if (!alone(env, env.read(i, fresh * kLineBytes, 3, 4, kBurstIncr, -1, locked_part))) return;
  }
  if (!alone(env, beat_write(env, 2, fresh_write, 1, locked_part))) return;
  expect_traffic(env, fresh, read_mark, 2, 0, "two reads through a mask of locked ways");
  expect_traffic(env, fresh_write, write_mark, 0, 1, "a partial write through a mask of locked ways");
  Counters after_na = read_counters(env);
  if (after_na.misses[locked_part] != 0 || after_na.hits[locked_part] != 0 ||
      after_na.occupancy[locked_part] != 0) {
    env.fault("accesses through a mask of locked ways were counted or allocated");
  }

  // Allocate outside the locked ways
  const uint64_t normal = line_in(slices_log2, 0, 79, 0x9000);
  const Traffic normal_mark = mark(env, normal);
  for (int i = 0; i < 2; i++) {
    if (!alone(env, env.read(3, normal * kLineBytes, 3, 4, kBurstIncr, -1, 0))) return;
  }
  expect_traffic(env, normal, normal_mark, all_ways ? 2 : 1, 0, "two reads of partition 0");

  // Exit in keep mode. The locks go at once, so a line of partition 6 issued right after the
  // EXIT write must allocate in a way the exit unlocked.
  env.note("CAR exit in keep mode");
  const uint64_t exit_start = env.cycle;
  if (!must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT")) return;
  env.model.car_end(env.cycle);
  const uint64_t unlocked = line_in(slices_log2, 0, 80, 0x9000);
  const Traffic unlocked_mark = mark(env, unlocked);
  env.read(4, unlocked * kLineBytes, 3, 4, kBurstIncr, -1, locked_part);
  const uint32_t first = env.apb_read(reg::kStatus);
  if (first & reg::kStatusCarLive) env.fault("STATUS.CAR_LIVE still set after a keep exit");
  uint64_t busy_until = (first & reg::kStatusCarBusy) ? env.cycle : 0;
  while ((env.apb_read(reg::kStatus) & reg::kStatusCarBusy) && env.cycle - exit_start < 100000) {
    busy_until = env.cycle;
  }

  // The specification says neither whether a keep exit shows CAR_BUSY nor whether it raises
  // MAINT_DONE, so report both only
  printf("MEASURE keep exit: STATUS.CAR_BUSY seen until %llu cycles after the EXIT write started, "
         "IRQ_STATUS.MAINT_DONE %u\n",
         static_cast<unsigned long long>(busy_until ? busy_until - exit_start : 0),
         (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) ? 1u : 0u);
  if (!env.drain()) return;
  if (!alone(env, env.read(4, unlocked * kLineBytes, 3, 4, kBurstIncr, -1, locked_part))) return;
  expect_traffic(env, unlocked, unlocked_mark, 1, 0, "two reads through ways the keep exit unlocked");
  const Counters kept = read_counters(env);
  if (kept.occupancy[part] != static_cast<int64_t>(lines) - 1 || kept.occupancy[locked_part] != 1) {
    env.fault("after the keep exit and one install in an unlocked way, CNT_OCCUPANCY" + std::to_string(part) +
              " reads " + std::to_string(kept.occupancy[part]) + " and CNT_OCCUPANCY" +
              std::to_string(locked_part) + " " + std::to_string(kept.occupancy[locked_part]) + ", expected " +
              std::to_string(lines - 1) + " and 1");
  }

  // Read kept lines
  const uint64_t reads_before = env.ddr.reads;
  for (int i = 0; i < 20; i++) env.read(i % kNumPorts, inside.pool[env.rng() % inside.pool.size()] * kLineBytes);
  if (!env.drain()) return;
  if (env.ddr.reads != reads_before) env.fault("window lines kept by the exit were read from memory");
  set_mask(env, locked_part, 0xFFFF);
}

enum class Kind { kHeader, kPayload, kOrdinary };

// Hinted writes at the edges of the windows: buffer and header boundaries, the last buffer
// of a window of 2,047 buffers above 4 GiB, the lines just outside each window, a disabled
// window, unhinted writes and hints on the ports without a window
void test_stash_edges(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  const uint8_t user_part = 2;
  std::array<Window, 3> win;
  win[0].base = 0xA500000000ULL;
  win[0].size_code = 3;
  win[0].hdr = 8;
  win[0].bufs = 2047;
  win[0].part = 6;
  win[0].enabled = true;
  win[1].base = 0x20000800ULL;
  win[1].size_code = 0;
  win[1].hdr = 1;
  win[1].bufs = 1000;
  win[1].part = 5;
  win[1].enabled = true;
  win[2].base = 0x30000000ULL;
  win[2].size_code = 1;
  win[2].hdr = 2;
  win[2].bufs = 4;
  win[2].part = 7;
  win[2].enabled = false;
  for (int r = 0; r < 3; r++) {
    win[r].buf = 2048ULL << win[r].size_code;
    program_window(env, r, win[r]);
  }

  struct Case {
    int port;
    uint64_t line;
    bool hint;
    Kind kind;
    int part;
    std::string name;
  };
  std::vector<Case> cases;
  for (int r = 0; r < 2; r++) {
    const Window& w = win[r];
    const int p = 1 + r;
    const std::string radio = "radio " + std::to_string(r) + ": ";
    cases.push_back({p, w.first(), true, Kind::kHeader, w.part, radio + "first header line"});
    cases.push_back({p, w.first() + w.hdr - 1, true, Kind::kHeader, w.part, radio + "last header line of buffer 0"});
    cases.push_back({p, w.first() + w.hdr, true, Kind::kPayload, 0, radio + "first payload line of buffer 0"});
    cases.push_back({p, w.buffer(1) - 1, true, Kind::kPayload, 0, radio + "last line of buffer 0"});
    cases.push_back({p, w.buffer(1), true, Kind::kHeader, w.part, radio + "first line of buffer 1"});
    cases.push_back({p, w.buffer(w.bufs / 2) + w.hdr - 1, true, Kind::kHeader, w.part, radio + "last header line of a middle buffer"});
    cases.push_back({p, w.buffer(w.bufs - 1), true, Kind::kHeader, w.part, radio + "first line of the last buffer"});
    cases.push_back({p, w.buffer(w.bufs - 1) + w.hdr, true, Kind::kPayload, 0, radio + "first payload line of the last buffer"});
    cases.push_back({p, w.end() - 1, true, Kind::kPayload, 0, radio + "last line of the window"});
    cases.push_back({p, w.end(), true, Kind::kOrdinary, user_part, radio + "first line past the window"});
    cases.push_back({p, w.first() - 1, true, Kind::kOrdinary, user_part, radio + "line below the window"});
    cases.push_back({p, w.buffer(2), false, Kind::kOrdinary, user_part, radio + "header line without the hint"});
    cases.push_back({p, w.buffer(2) + w.hdr, false, Kind::kOrdinary, user_part, radio + "payload line without the hint"});
    cases.push_back({0, w.buffer(3), true, Kind::kOrdinary, user_part, radio + "header line hinted on port 0"});
    cases.push_back({4, w.buffer(3) + w.hdr, true, Kind::kOrdinary, user_part, radio + "payload line hinted on port 4"});
    cases.push_back({2 - r, w.buffer(4), true, Kind::kOrdinary, user_part, radio + "header line hinted on the other radio's port"});
  }
  cases.push_back({3, win[2].first(), true, Kind::kOrdinary, user_part, "radio 2: header line of a disabled window"});
  cases.push_back({3, win[2].first() + win[2].hdr, true, Kind::kOrdinary, user_part, "radio 2: payload line of a disabled window"});

  // Write each case alone
  Counters want;
  std::set<uint64_t> done;
  for (const Case& c : cases) {
    if (!done.insert(c.line).second) continue;
    const Traffic before = mark(env, c.line);
    const uint8_t user = static_cast<uint8_t>(user_part | (c.hint ? 8 : 0));
    if (!alone(env, beat_write(env, c.port, c.line, static_cast<int>(env.rng() % 4), user))) return;
    const std::string what = c.name + " (" + hex(c.line * kLineBytes) + ", port " + std::to_string(c.port) + ")";
    if (c.kind == Kind::kPayload) {
      expect_traffic(env, c.line, before, 0, 1, what + ", payload miss");
      dram_check_now(env, {c.line}, (what + ", payload in DRAM").c_str());
    } else {
      expect_traffic(env, c.line, before, 1, 0, what + (c.kind == Kind::kHeader ? ", header miss" : ", ordinary miss"));
      want.occupancy[c.part]++;
      want.misses[c.part]++;
    }
    if (!check_counters(env, want, what)) return;
  }

  // Write a whole header line
  const uint64_t whole = win[0].buffer(5) + 3;
  Traffic before = mark(env, whole);
  if (!alone(env, env.write(1, whole * kLineBytes, 3, 4, kBurstIncr, -1, 8 | user_part))) return;
  expect_traffic(env, whole, before, 0, 0, "whole header line");
  want.occupancy[win[0].part]++;
  want.misses[win[0].part]++;
  if (!check_counters(env, want, "whole header line")) return;

  // Write cached payload and header lines
  for (int r = 0; r < 2; r++) {
    const uint64_t payload = win[r].buffer(6) + win[r].hdr;
    const uint64_t header = win[r].buffer(7);
    for (uint64_t line : {payload, header}) {
      if (!alone(env, env.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, 0))) return;
      want.occupancy[0]++;
      want.misses[0]++;
    }
    const Traffic payload_mark = mark(env, payload);
    const Traffic header_mark = mark(env, header);
    if (!alone(env, beat_write(env, 1 + r, payload, 2, 8 | user_part))) return;
    if (!alone(env, beat_write(env, 1 + r, header, 2, 8 | user_part))) return;
    expect_traffic(env, payload, payload_mark, 0, 0, "payload write hit");
    expect_traffic(env, header, header_mark, 0, 0, "header write hit");
    want.hits[user_part]++;
    want.hits[win[r].part]++;
    if (!check_counters(env, want, "radio " + std::to_string(r) + " payload and header write hits")) return;
  }

  for (int r = 0; r < 3; r++) {
    must_write(env, reg::kStashCfg + reg::kStashStride * r, (1u << 4) | (1u << 16), "STASHr_CFG off");
  }
  env.readback();
}

// Lines cached before the cache is disabled still hit and are written back by maintenance,
// while misses allocate nothing; MAINT_DONE drives o_irq_maint only when enabled
void test_disabled_hits(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE");
  std::vector<uint64_t> dirty;
  std::vector<uint64_t> clean;
  std::vector<uint64_t> fresh;
  for (int i = 0; i < 8; i++) {
    dirty.push_back(line_in(slices_log2, i % 4, 11 * i + 3, 0x200 + static_cast<uint64_t>(i)));
    clean.push_back(line_in(slices_log2, i % 4, 11 * i + 100, 0x200 + static_cast<uint64_t>(i)));
    fresh.push_back(line_in(slices_log2, i % 4, 11 * i + 3, 0x900 + static_cast<uint64_t>(i)));
  }

  // Cache dirty and clean lines
  for (int i = 0; i < 8; i++) {
    env.write(i % kNumPorts, dirty[i] * kLineBytes, 3, 4, kBurstIncr);
    env.read((i + 1) % kNumPorts, clean[i] * kLineBytes, 3, 4, kBurstIncr);
  }
  if (!env.drain()) return;
  must_write(env, reg::kCntClear, 1, "CNT_CLEAR");
  must_write(env, reg::kCtrl, static_cast<uint32_t>(slices_log2) << reg::kCtrlSlicesShift, "CTRL disable");
  env.note("cache disabled with 8 dirty and 8 clean lines");

  // Read the cached lines
  std::vector<uint64_t> cached = dirty;
  cached.insert(cached.end(), clean.begin(), clean.end());
  std::vector<Traffic> marks;
  for (uint64_t line : cached) marks.push_back(mark(env, line));
  for (size_t i = 0; i < cached.size(); i++) {
    if (!alone(env, env.read(static_cast<int>(i % kNumPorts), cached[i] * kLineBytes, 3, 4, kBurstIncr))) return;
  }
  for (size_t i = 0; i < cached.size(); i++) expect_traffic(env, cached[i], marks[i], 0, 0, "read of a cached line, cache disabled");
  Counters want;
  want.occupancy[0] = 16;
  want.hits[0] = 16;
  check_counters(env, want, "after reading the cached lines with the cache disabled");

  // Miss without allocating
  for (uint64_t line : fresh) {
    const Traffic m = mark(env, line);
    for (int i = 0; i < 2; i++) {
      if (!alone(env, env.read(i, line * kLineBytes, 3, 4, kBurstIncr))) return;
    }
    if (!alone(env, beat_write(env, 2, line, 1, 0))) return;
    expect_traffic(env, line, m, 2, 1, "two reads and a partial write of an absent line, cache disabled");
  }
  check_counters(env, want, "after misses with the cache disabled");

  // Write to cached lines
  std::vector<int> through(cached.size(), 0);
  for (size_t i = 0; i < cached.size(); i += 2) {
    const Traffic m = mark(env, cached[i]);
    if (!alone(env, beat_write(env, 3, cached[i], 0, 0))) return;
    through[i] = writes_of(env, cached[i], m.log);
    if (reads_of(env, cached[i]) != m.reads) env.fault("a write to a cached line read memory, cache disabled");
  }
  int written_through = 0;
  for (int t : through) written_through += t;
  env.note("%d of 8 writes to cached lines went to DRAM with the cache disabled", written_through);
  for (size_t i = 0; i < cached.size(); i++) env.read(static_cast<int>(i % kNumPorts), cached[i] * kLineBytes);
  if (!env.drain()) return;

  // Clean and invalidate each line
  for (size_t i = 0; i < cached.size(); i++) marks[i] = mark(env, cached[i]);
  for (size_t i = 0; i < cached.size(); i++) {
    MaintOp op;
    op.op = kOpCleanInval;
    op.scope = kScopeRange;
    op.first = op.last = cached[i] * kLineBytes;
    const uint64_t start = maint_begin(env, op);
    uint64_t done = 0;
    while (!env.hung && env.cycle - start < 100000) {
      if (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) {
        done = env.cycle;
        break;
      }
      env.run(4);
    }
    env.model.unpin(start);
    if (!done) {
      env.fault("MAINT_DONE not raised by a clean-and-invalidate with the cache disabled");
      return;
    }
    dram_check_between(env, {cached[i]}, start, done, "clean-and-invalidate with the cache disabled");

    // Check the interrupt mask once
    if (i == 0) {
      env.run(2);
      if (env.pins.irq_maint) env.fault("o_irq_maint high with IRQ_ENABLE.MAINT_DONE clear");
      must_write(env, reg::kIrqEnable, reg::kIrqErr | reg::kIrqMaintDone, "IRQ_ENABLE");
      env.run(2);
      if (!env.pins.irq_maint) env.fault("o_irq_maint low with MAINT_DONE set and enabled");
    }
    must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS clear");
    env.run(2);
    if (env.pins.irq_maint) env.fault("o_irq_maint high after MAINT_DONE was cleared");
  }
  for (size_t i = 0; i < cached.size(); i++) {
    const bool was_dirty = i < dirty.size() || (i % 2 == 0 && through[i] == 0);
    expect_traffic(env, cached[i], marks[i], 0, was_dirty ? 1 : 0, "clean-and-invalidate with the cache disabled");
  }

  // Check nothing stays
  expect_reg(env, reg::kStatus, reg::kStatusEmpty, reg::kStatusEmpty, "STATUS.EMPTY after the invalidate");
  for (size_t i = 0; i < cached.size(); i++) marks[i] = mark(env, cached[i]);
  for (size_t i = 0; i < cached.size(); i++) env.read(static_cast<int>(i % kNumPorts), cached[i] * kLineBytes);
  if (!env.drain()) return;
  for (size_t i = 0; i < cached.size(); i++) expect_traffic(env, cached[i], marks[i], 1, 0, "read after the invalidate");

  // Enable again
  env.configure(true, slices_log2);
  for (size_t i = 0; i < cached.size(); i++) env.read(static_cast<int>(i % kNumPorts), cached[i] * kLineBytes);
  if (!env.drain()) return;
  env.readback();
}

// Memory-ready low after it rose: hits, misses and writes outside a window are refused with
// SLVERR, change no line and no counter and cause no memory traffic; a long burst accepted
// while memory is not ready stays refused on every beat after memory becomes ready
void test_not_ready(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  std::vector<uint64_t> dirty;
  std::vector<uint64_t> clean;
  std::vector<uint64_t> fresh;
  for (int i = 0; i < 4; i++) {
    dirty.push_back(line_in(slices_log2, i, 40 + i, 0x300));
    clean.push_back(line_in(slices_log2, i, 50 + i, 0x300));
    fresh.push_back(line_in(slices_log2, i, 60 + i, 0x300));
  }
  for (int i = 0; i < 4; i++) {
    env.write(i, dirty[i] * kLineBytes, 3, 4, kBurstIncr);
    env.read(i + 1, clean[i] * kLineBytes, 3, 4, kBurstIncr);
  }
  if (!env.drain()) return;
  must_write(env, reg::kCntClear, 1, "CNT_CLEAR");
  const Counters before = read_counters(env);

  // Drop memory-ready
  env.set_mem_ready(false);
  env.run(10);
  expect_reg(env, reg::kStatus, reg::kStatusMemReady, 0, "STATUS.MEM_READY after memory-ready fell");
  const uint64_t reads = env.ddr.reads;
  const uint64_t writes = env.ddr.writes;
  for (int i = 0; i < 4; i++) {
    const TxnPtr txns[] = {env.read(i, dirty[i] * kLineBytes, 3, 4, kBurstIncr),
                           env.read(i + 1, clean[i] * kLineBytes, 1, 4, kBurstIncr),
                           beat_write(env, (i + 2) % kNumPorts, dirty[i], 1, 0),
                           beat_write(env, (i + 3) % kNumPorts, clean[i], 2, 0),
                           env.read(i, fresh[i] * kLineBytes + 8, 0, 3, kBurstIncr),
                           env.write(i + 1, fresh[i] * kLineBytes, 3, 4, kBurstIncr)};
    for (const TxnPtr& t : txns) t->expect_resp = kRespSlverr;
  }
  if (!env.drain()) return;
  if (env.ddr.reads != reads || env.ddr.writes != writes) env.fault("memory traffic while memory-ready was low");
  const Counters after = read_counters(env);
  for (int p = 0; p < kParts; p++) {
    if (after.hits[p] != before.hits[p] || after.misses[p] != before.misses[p] ||
        after.occupancy[p] != before.occupancy[p]) {
      env.fault("refused accesses changed the counters of partition " + std::to_string(p));
    }
  }

  // Raise memory-ready under a refused burst
  env.port[2]->knobs.r_stall = 90;
  TxnPtr long_read = env.read(2, 0x7000000ULL, 255, 4, kBurstIncr);
  long_read->expect_resp = kRespSlverr;
  while (!long_read->accepted && !env.hung) env.step();
  env.run(4);
  env.set_mem_ready(true);
  if (!env.wait_done(long_read)) return;
  env.note("256-beat read accepted at %llu with memory not ready, memory ready at %llu, last beat at %llu",
           static_cast<unsigned long long>(long_read->t_accept),
           static_cast<unsigned long long>(long_read->t_accept + 4),
           static_cast<unsigned long long>(long_read->t_done));
  env.port[2]->knobs.r_stall = 0;
  env.run(10);

  // Read the cached lines again
  std::vector<uint64_t> cached = dirty;
  cached.insert(cached.end(), clean.begin(), clean.end());
  std::vector<Traffic> marks;
  for (uint64_t line : cached) marks.push_back(mark(env, line));
  for (size_t i = 0; i < cached.size(); i++) env.read(static_cast<int>(i % kNumPorts), cached[i] * kLineBytes);
  if (!env.drain()) return;
  for (size_t i = 0; i < cached.size(); i++) expect_traffic(env, cached[i], marks[i], 0, 0, "read after memory-ready rose again");
  env.readback();
}

// Writes that cover whole lines with narrow, unaligned, WRAP and multi-line bursts allocate
// without a memory read; writes that leave any byte of a line out read it once. Each burst
// goes to fresh lines, and every line it touches is one home miss of partition 0.
void test_full_lines(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  struct Case {
    const char* name;
    uint64_t offset;
    int len;
    int size;
    int burst;
    // Memory reads of each line the burst touches, in address order
    std::vector<int> reads;
    // Strobe bit cleared in beat 0, or -1
    int hole;
  };
  const std::vector<Case> cases = {
      {"INCR 8 x 8 bytes", 0, 7, 3, kBurstIncr, {0}, -1},
      {"INCR 64 x 1 byte", 0, 63, 0, kBurstIncr, {0}, -1},
      {"INCR 16 x 4 bytes", 0, 15, 2, kBurstIncr, {0}, -1},
      {"INCR 32 x 2 bytes", 0, 31, 1, kBurstIncr, {0}, -1},
      {"INCR 12 x 16 bytes over three lines", 0, 11, 4, kBurstIncr, {0, 0, 0}, -1},
      {"INCR 5 x 16 bytes from offset 48", 48, 4, 4, kBurstIncr, {1, 0}, -1},
      {"INCR 5 x 16 bytes from offset 3", 3, 4, 4, kBurstIncr, {1, 1}, -1},
      {"INCR 9 x 8 bytes from offset 56", 56, 8, 3, kBurstIncr, {1, 0}, -1},
      {"WRAP 16 x 4 bytes from offset 20", 20, 15, 2, kBurstWrap, {0}, -1},
      {"WRAP 4 x 16 bytes from offset 48", 48, 3, 4, kBurstWrap, {0}, -1},
      {"WRAP 2 x 16 bytes", 16, 1, 4, kBurstWrap, {1}, -1},
      {"INCR 4 x 16 bytes with one strobe clear", 0, 3, 4, kBurstIncr, {1}, 5},
      {"FIXED 4 x 16 bytes", 0, 3, 4, kBurstFixed, {1}, -1},
      {"INCR 64 x 16 bytes over sixteen lines", 0, 63, 4, kBurstIncr,
       std::vector<int>(16, 0), -1},
  };
  Counters want;
  uint64_t area = 0x20000000ULL;
  for (const Case& c : cases) {
    const uint64_t first = area / kLineBytes;
    area += 0x2000;
    std::vector<Traffic> marks;
    for (size_t i = 0; i < c.reads.size(); i++) marks.push_back(mark(env, first + i));
    TxnPtr t = env.write(static_cast<int>(env.rng() % kNumPorts), first * kLineBytes + c.offset, c.len,
                         c.size, c.burst, -1, 0, true);
    if (c.hole >= 0) t->wstrb[0] &= static_cast<uint16_t>(~(1u << c.hole));
    if (!alone(env, t)) return;
    for (size_t i = 0; i < c.reads.size(); i++) {
      expect_traffic(env, first + i, marks[i], static_cast<uint64_t>(c.reads[i]), 0, c.name);
    }
    want.occupancy[0] += static_cast<int64_t>(c.reads.size());
    want.misses[0] += static_cast<int64_t>(c.reads.size());

    // The specification does not say how many line requests a FIXED burst makes, so report
    // its miss count and check only its occupancy
    if (c.burst == kBurstFixed) {
      const Counters got = read_counters(env);
      printf("MEASURE %s to one absent line: %lld home misses, %lld hits\n", c.name,
             static_cast<long long>(got.misses[0] - want.misses[0] + 1),
             static_cast<long long>(got.hits[0] - want.hits[0]));
      want.misses[0] = got.misses[0];
      want.hits[0] = got.hits[0];
    }
    if (!check_counters(env, want, c.name)) return;
  }

  // A WRAP burst that visits its first line twice; the specification does not say whether
  // that is one line request or two, so that line's reads and the counts are reported only
  const uint64_t first = area / kLineBytes;
  std::vector<Traffic> marks;
  for (int i = 0; i < 4; i++) marks.push_back(mark(env, first + static_cast<uint64_t>(i)));
  if (!alone(env, env.write(1, first * kLineBytes + 0x20, 15, 4, kBurstWrap, -1, 0, true))) return;
  for (int i = 1; i < 4; i++) {
    expect_traffic(env, first + static_cast<uint64_t>(i), marks[static_cast<size_t>(i)], 0, 0,
                   "WRAP 16 x 16 bytes from offset 32 of a 256-byte block");
  }
  const Counters wrap = read_counters(env);
  printf("MEASURE WRAP write visiting its first line twice: %llu memory reads of that line, "
         "%lld home misses and %lld hits for 4 lines\n",
         static_cast<unsigned long long>(reads_of(env, first) - marks[0].reads),
         static_cast<long long>(wrap.misses[0] - want.misses[0]),
         static_cast<long long>(wrap.hits[0] - want.hits[0]));
  env.readback();
}

// Partition maintenance over retained copies

// Idle cycles after an access, so that the next sweep sees its pressure change
constexpr int kSweepIdle = 140;

bool one_access(Env& env, const TxnPtr& t) {
  if (!alone(env, t)) return false;
  env.run(kSweepIdle);
  return true;
}

struct Held {
  uint64_t line = 0;
  uint64_t pusher = 0;
  int part = 0;
  bool dirty = false;
  int dest = -1;
};

// One slice with retention on. Lines of partitions 1 and 2 are retained in other sets, dirty
// or clean, and a clean-and-invalidate (odd seeds) or an invalidate (even seeds) of
// partition 1 must remove its home and retained copies and free their pointers, write back
// exactly the dirty ones when it cleans, and leave partition 2 as it was.
void test_part_maint_retained(Env& env) {
  const bool clean = env.seed % 2 == 1;
  end_check_options().audit_required = true;
  if (!bring_up(env, true, 0)) return;
  if (!backdoor_present()) {
    env.fault("the test reads the slice through the backdoor, which this build lacks");
    return;
  }
  must_write(env, reg::kCtrl, ctrl_word(0, false, true, false), "CTRL with retention");
  set_mask(env, 1, 0x0001);
  set_mask(env, 2, 0x0002);
  set_mask(env, 7, 0x8000);
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 100;
  env.run(kSweepIdle);

  // Retain one line per home
  const struct {
    int home;
    int part;
    bool dirty;
  } plan[] = {{0, 1, true}, {2, 1, false}, {4, 1, true}, {6, 2, true}, {8, 2, false}};
  std::vector<Held> held;
  for (const auto& step : plan) {
    Held h;
    h.part = step.part;
    h.dirty = step.dirty;
    h.line = line_in(0, 0, step.home, 0x100);
    h.pusher = line_in(0, 0, step.home, 0x101);
    const uint8_t user = static_cast<uint8_t>(step.part);
    const TxnPtr first = step.dirty ? env.write(0, h.line * kLineBytes, 3, 4, kBurstIncr, -1, user)
                                    : env.read(0, h.line * kLineBytes, 3, 4, kBurstIncr, -1, user);
    if (!one_access(env, first)) return;
    if (!one_access(env, env.read(1, h.pusher * kLineBytes, 3, 4, kBurstIncr, -1, user))) return;
    int way = -1;
    if (!find_retained(0, h.line, &h.dest, &way)) {
      env.fault("setup: line " + hex(h.line * kLineBytes) + " of set " + std::to_string(step.home) +
                " was not retained");
      return;
    }
    env.note("partition %d line %s (%s) retained in set %d way %d", h.part, hex(h.line * kLineBytes).c_str(),
             h.dirty ? "dirty" : "clean", h.dest, way);
    if (!one_access(env, env.read(2, line_in(0, 0, h.dest, 0x200) * kLineBytes, 3, 4, kBurstIncr, -1, 7))) return;
    held.push_back(h);
  }
  std::vector<int> dests;
  for (const Held& h : held) dests.push_back(h.dest);

  // Run the partition command
  std::vector<Traffic> marks;
  for (const Held& h : held) {
    marks.push_back(mark(env, h.line));
    marks.push_back(mark(env, h.pusher));
  }
  const uint32_t ret_hits = env.apb_read(reg::kCntRetHits);
  MaintOp op;
  op.op = clean ? kOpCleanInval : kOpInval;
  op.scope = kScopePart;
  op.part = 1;
  env.note("%s of partition 1", clean ? "clean-and-invalidate" : "invalidate");
  if (!maint_run(env, op, "partition command").second) return;
  if (!env.drain()) return;

  // Check both partitions
  for (size_t i = 0; i < held.size(); i++) {
    const Held& h = held[i];
    const bool target = h.part == 1;
    const std::string what = "partition " + std::to_string(h.part) + " line " + hex(h.line * kLineBytes);
    const int copies = copies_of(0, h.line, dests);
    int dest = -1;
    int way = -1;
    const bool retained = find_retained(0, h.line, &dest, &way);
    if (target && copies != 0) env.fault(what + ": " + std::to_string(copies) + " copies left by the command");
    if (!target && !retained) env.fault(what + ": retained copy lost by a command on another partition");
    if (target && live_pointers(0, static_cast<int>(h.line % kSets)) != 0) {
      env.fault(what + ": its home set keeps a live pointer");
    }
    if (target != (home_way(0, h.pusher) < 0)) {
      env.fault(what + ": its set's other line is " + (target ? "still cached" : "gone"));
    }
    expect_traffic(env, h.line, marks[2 * i], 0, target && clean && h.dirty ? 1 : 0, what + ", the command");
    expect_traffic(env, h.pusher, marks[2 * i + 1], 0, 0, what + ", its set's other line, the command");
  }
  const Counters after = read_counters(env);
  if (after.occupancy[1] != 0 || after.occupancy[2] != 4 || after.occupancy[7] != 5) {
    env.fault("CNT_OCCUPANCY of partitions 1, 2 and 7 reads " + std::to_string(after.occupancy[1]) + ", " +
              std::to_string(after.occupancy[2]) + " and " + std::to_string(after.occupancy[7]) +
              ", expected 0, 4 and 5");
  }

  // Read every line again
  if (!clean) {
    for (const Held& h : held) {
      if (h.part == 1 && h.dirty) env.model.set_line(h.line, env.ddr.read_line(h.line));
    }
  }
  for (size_t i = 0; i < held.size(); i++) marks[2 * i] = mark(env, held[i].line);
  for (const Held& h : held) {
    if (!one_access(env, env.read(3, h.line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(h.part)))) return;
  }
  for (size_t i = 0; i < held.size(); i++) {
    const bool target = held[i].part == 1;
    expect_traffic(env, held[i].line, marks[2 * i], target ? 1 : 0, 0, "read after the partition command");
  }
  const uint32_t ret_hits_after = env.apb_read(reg::kCntRetHits);
  if (ret_hits_after - ret_hits != 2) {
    env.fault("CNT_RET_HITS grew by " + std::to_string(ret_hits_after - ret_hits) +
              " for the reads after the command, expected 2 (partition 2 only)");
  }
}

// Maintenance while CAR is live skips the locked ways, whatever the scope: a set/way
// invalidate of a locked way, range invalidates inside the window, an invalidate of the CAR
// partition before memory-ready, and a range clean-and-invalidate inside the window after it.
// Every window line must keep its data, with no memory traffic.
void test_car_maint(Env& env) {
  const int slices_log2 = 0;
  const int ways = 2;
  const int part = 3;
  if (!bring_up(env, true, slices_log2, false)) return;
  const uint64_t base = 0x10000000ULL;
  const uint64_t size = static_cast<uint64_t>(ways) * kWay;
  must_write(env, reg::kCarCtrl, static_cast<uint32_t>(ways) | (static_cast<uint32_t>(part) << 12), "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, base, "CAR_BASE");
  const uint64_t enter = env.cycle;
  env.model.pin(enter);
  if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return;
  if (!maint_wait(env, "CAR entry")) return;
  env.model.unpin(enter);
  const LineData zero{};
  std::vector<uint64_t> window;
  for (uint64_t a = base; a < base + size; a += kLineBytes) {
    window.push_back(a / kLineBytes);
    env.model.set_line(a / kLineBytes, zero);
  }
  env.model.car_live(base, size, env.cycle);
  const int64_t lines = static_cast<int64_t>(window.size());

  // Write a sample of the window
  std::vector<uint64_t> sample = {window.front(), window.back()};
  for (int i = 0; i < 16; i++) sample.push_back(window[static_cast<size_t>(i)]);
  for (int i = 0; i < 30; i++) sample.push_back(window[env.rng() % window.size()]);
  std::sort(sample.begin(), sample.end());
  sample.erase(std::unique(sample.begin(), sample.end()), sample.end());
  for (size_t i = 0; i < sample.size(); i++) {
    env.write(static_cast<int>(i % kNumPorts), sample[i] * kLineBytes, 3, 4, kBurstIncr, -1, 0, i % 3 != 0);
  }
  if (!env.drain()) return;

  // Read back the sample
  auto check_window = [&](const std::string& what) {
    const uint64_t reads = env.ddr.reads;
    const uint64_t writes = env.ddr.writes;
    for (size_t i = 0; i < sample.size(); i++) {
      TxnPtr t = env.read(static_cast<int>(i % kNumPorts), sample[i] * kLineBytes, 3, 4, kBurstIncr);
      t->expect_resp = kRespOkay;
    }
    if (!env.drain()) return false;
    if (env.ddr.reads != reads || env.ddr.writes != writes) env.fault(what + ": memory traffic");
    const int64_t held = read_counters(env).occupancy[part];
    if (held != lines) {
      env.fault(what + ": CNT_OCCUPANCY" + std::to_string(part) + " reads " + std::to_string(held) +
                ", expected " + std::to_string(lines));
    }
    return true;
  };

  // Invalidate a locked way
  const uint64_t target = sample[sample.size() / 2];
  const int target_way = home_way(0, target);
  if (target_way < 0 || target_way >= ways) {
    env.fault("setup: window line " + hex(target * kLineBytes) + " is not in a locked way");
    return;
  }
  MaintOp op;
  op.op = kOpInval;
  op.scope = kScopeSetWay;
  op.set = static_cast<int>(target % kSets);
  op.way = target_way;
  env.note("set/way invalidate of set %d way %d with CAR live", op.set, op.way);
  if (!maint_run(env, op, "set/way invalidate of a locked way").second) return;
  if (!check_window("set/way invalidate of a locked way")) return;

  // Invalidate ranges in the window
  op = MaintOp();
  op.op = kOpInval;
  op.scope = kScopeRange;
  op.first = base;
  op.last = base + 16 * kLineBytes - 1;
  env.note("range invalidate of the first 16 window lines");
  if (!maint_run(env, op, "range invalidate inside the window").second) return;
  if (!check_window("range invalidate inside the window")) return;
  op.first = op.last = target * kLineBytes;
  if (!maint_run(env, op, "one-line range invalidate inside the window").second) return;
  if (!check_window("one-line range invalidate inside the window")) return;

  // Invalidate the CAR partition
  op = MaintOp();
  op.op = kOpInval;
  op.scope = kScopePart;
  op.part = part;
  env.note("invalidate of partition %d, the CAR partition", part);
  if (!maint_run(env, op, "invalidate of the CAR partition").second) return;
  if (!check_window("invalidate of the CAR partition")) return;

  // Clean a range with memory ready
  env.set_mem_ready(true);
  env.run(10);
  op = MaintOp();
  op.op = kOpCleanInval;
  op.scope = kScopeRange;
  op.first = base;
  op.last = base + 16 * kLineBytes - 1;
  env.note("clean-and-invalidate of the first 16 window lines with memory ready");
  if (!maint_run(env, op, "clean-and-invalidate inside the window").second) return;
  check_window("clean-and-invalidate inside the window");
}

// Unloaded read hits of every kind on every port, four slices: at most 16 cycles from AR
// accepted to the first R beat
void test_hit_latency_kinds(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 2 * kNumPorts * 12; i++) lines.push_back(0x90000 + static_cast<uint64_t>(i) * 5);
  for (size_t i = 0; i < lines.size(); i++) {
    env.read(static_cast<int>(i % kNumPorts), lines[i] * kLineBytes, 3, 4, kBurstIncr);
    env.read(static_cast<int>(i % kNumPorts), (lines[i] + 1) * kLineBytes, 3, 4, kBurstIncr);
  }
  if (!env.drain()) return;
  const uint64_t reads = env.ddr.reads;
  uint64_t worst = 0;
  size_t next = 0;
  for (int p = 0; p < kNumPorts; p++) {
    for (const BurstKind& k : hit_kinds()) {
      env.run(40);
      TxnPtr t = env.read(p, lines[next++] * kLineBytes + k.offset, k.len, k.size, k.burst, p + 1);
      if (!env.wait_done(t)) return;
      const uint64_t latency = t->t_first - t->t_accept;
      worst = std::max(worst, latency);
      if (p == 0) env.note("%s: %llu cycles", k.name, static_cast<unsigned long long>(latency));
      if (latency > 16) {
        char buf[200];
        snprintf(buf, sizeof(buf),
                 "port %d, %s at %s: read hit took %llu cycles from AR accepted (cycle %llu) to the first R beat "
                 "(cycle %llu)",
                 p, k.name, hex(t->addr).c_str(), static_cast<unsigned long long>(latency),
                 static_cast<unsigned long long>(t->t_accept), static_cast<unsigned long long>(t->t_first));
        env.fault(buf);
      }
    }
  }
  if (env.ddr.reads != reads) env.fault("a read of a cached line reached memory");
  printf("MEASURE read hits of every kind on every port: worst %llu cycles (target at most 16)\n",
         static_cast<unsigned long long>(worst));
}

// Same-ID order between bursts refused for memory-ready and bursts the cache serves: refused
// reads and writes queue behind older bursts of their ID, both while a miss waits for
// memory-ready to rise again and, before memory-ready, around hits of a live CAR window
void test_refused_order(Env& env) {
  const int slices_log2 = 2;
  const bool car = env.seed % 2 == 0;
  if (!bring_up(env, true, slices_log2, !car)) return;
  std::vector<TxnPtr> txns;
  if (!car) {
    // Queue refused bursts behind a miss
    const uint64_t cached = 0x123400;
    if (!alone(env, env.read(0, cached * kLineBytes, 3, 4, kBurstIncr))) return;
    env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 300;
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t fresh = 0x200000 + static_cast<uint64_t>(p) * 0x100;
      txns.push_back(env.read(p, fresh * kLineBytes, 3, 4, kBurstIncr, 7));
      txns.push_back(env.read(p, cached * kLineBytes, 3, 4, kBurstIncr, 7));
      txns.push_back(env.write(p, (fresh + 1) * kLineBytes + 16, 0, 4, kBurstIncr, 9, 0, true));
    }
    while (!env.hung && !std::all_of(txns.begin(), txns.end(), [](const TxnPtr& t) { return t->accepted; })) {
      env.step();
    }
    env.set_mem_ready(false);
    env.run(10);
    std::vector<TxnPtr> misses;
    for (int p = 0; p < kNumPorts; p++) misses.push_back(txns[static_cast<size_t>(3 * p)]);
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t fresh = 0x300000 + static_cast<uint64_t>(p) * 0x100;
      for (const TxnPtr& t : {env.read(p, cached * kLineBytes, 3, 4, kBurstIncr, 7),
                              env.read(p, fresh * kLineBytes, 1, 4, kBurstIncr, 7),
                              env.write(p, fresh * kLineBytes, 3, 4, kBurstIncr, 9),
                              env.read(p, cached * kLineBytes + 32, 0, 4, kBurstIncr, 7)}) {
        t->expect_resp = kRespSlverr;
        txns.push_back(t);
      }
    }
    env.run(400);
    env.note("memory-ready rises again with %zu bursts open",
             static_cast<size_t>(std::count_if(txns.begin(), txns.end(), [](const TxnPtr& t) { return !t->done; })));
    env.set_mem_ready(true);
    if (!env.drain()) return;

    // Check the aim
    int behind = 0;
    for (size_t i = 3 * kNumPorts; i < txns.size(); i++) {
      const TxnPtr& t = txns[i];
      behind += !t->write && t->t_accept < misses[static_cast<size_t>(t->port)]->t_done;
    }
    env.note("%d refused reads accepted while the older miss of their ID was open", behind);
    if (behind == 0) env.fault("no refused read met an open miss of its ID: the test lost its aim");
  } else {
    // Mix window hits and refused bursts
    const uint64_t base = 0x8000000ULL;
    const uint64_t size = 4ULL * kWay;
    must_write(env, reg::kCarCtrl, 1u | (2u << 12), "CAR_CTRL");
    write_addr(env, reg::kCarBaseLo, base, "CAR_BASE");
    const uint64_t enter = env.cycle;
    env.model.pin(enter);
    if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return;
    if (!maint_wait(env, "CAR entry")) return;
    env.model.unpin(enter);
    const LineData zero{};
    for (uint64_t a = base; a < base + size; a += kLineBytes) env.model.set_line(a / kLineBytes, zero);
    env.model.car_live(base, size, env.cycle);
    for (int p = 0; p < kNumPorts; p++) {
      for (int i = 0; i < 6; i++) {
        const uint64_t inside = base / kLineBytes + static_cast<uint64_t>(p * 64 + i * 7);
        const uint64_t outside = (base + 2 * size) / kLineBytes + static_cast<uint64_t>(p * 64 + i);
        txns.push_back(env.read(p, inside * kLineBytes, 7, 4, kBurstIncr, 7));
        TxnPtr refused = env.read(p, outside * kLineBytes, 3, 4, kBurstIncr, 7);
        refused->expect_resp = kRespSlverr;
        txns.push_back(refused);
        txns.push_back(env.write(p, inside * kLineBytes, 3, 4, kBurstIncr, 9));
        TxnPtr refused_write = env.write(p, outside * kLineBytes, 0, 4, kBurstIncr, 9);
        refused_write->expect_resp = kRespSlverr;
        txns.push_back(refused_write);
      }
    }
  }
  if (!env.drain()) return;
  int refused = 0;
  for (const TxnPtr& t : txns) {
    bool error = t->write && t->bresp != kRespOkay;
    for (uint8_t resp : t->rresp) error = error || resp != kRespOkay;
    refused += error;
  }
  env.note("%zu bursts with IDs 7 and 9 done, %d refused, order checked by the port models", txns.size(), refused);
}

// Stash payload writes, which bypass the cache on a miss, swept around a fill of their line
// and around the write-back of their line's dirty copy; and a partial header line whose
// fill fails. Later reads and DRAM must hold the payload bytes.
void test_payload_races(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  Window w;
  w.base = 0x50000000ULL;
  w.size_code = 0;
  w.buf = 2048;
  w.hdr = 1;
  w.bufs = 512;
  w.part = 5;
  w.enabled = true;
  program_window(env, 0, w);
  const uint8_t hint = 8;
  int buffer = 0;
  auto payload_line = [&]() { return w.buffer(buffer++) + 1 + env.rng() % 30; };

  // Sweep payload writes around a fill
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 200;
  int merged = 0;
  for (int offset = -6; offset <= 30; offset += 2) {
    const uint64_t line = payload_line();
    const Traffic m = mark(env, line);
    if (offset < 0) {
      beat_write(env, 1, line, static_cast<int>(env.rng() % 4), hint);
      env.run(static_cast<uint64_t>(-offset));
      env.read(0, line * kLineBytes, 3, 4, kBurstIncr);
    } else {
      env.read(0, line * kLineBytes, 3, 4, kBurstIncr);
      env.run(static_cast<uint64_t>(offset));
      beat_write(env, 1, line, static_cast<int>(env.rng() % 4), hint);
    }
    if (!env.drain()) return;
    merged += writes_of(env, line, m.log) == 0;
    if (!alone(env, env.read(2, line * kLineBytes, 3, 4, kBurstIncr))) return;
  }
  env.note("payload writes around a fill: %d of 19 updated the cached line instead of DRAM", merged);

  // Sweep payload writes around a write-back
  set_mask(env, 6, 0x0001);
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  int evicted_first = 0;
  for (int offset = 40; offset <= 100; offset += 3) {
    const uint64_t line = payload_line();
    const uint64_t set = line % kSets;
    const uint64_t pusher = line_in(slices_log2, slice_of(line, slices_log2), static_cast<int>(set), 0x3000);
    if (!alone(env, env.write(3, line * kLineBytes, 3, 4, kBurstIncr, -1, 6))) return;
    const size_t log = env.ddr.write_log.size();
    env.read(4, pusher * kLineBytes, 3, 4, kBurstIncr, -1, 6);
    env.run(static_cast<uint64_t>(offset));
    beat_write(env, 1, line, static_cast<int>(env.rng() % 4), hint);
    if (!env.drain()) return;
    const int writes = writes_of(env, line, log);
    evicted_first += writes == 2;
    if (writes < 1 || writes > 2) {
      env.fault("line " + hex(line * kLineBytes) + ": " + std::to_string(writes) +
                " memory writes for a write-back and a payload write");
    }
    if (home_way(slice_of(line, slices_log2), line) >= 0) {
      env.fault("line " + hex(line * kLineBytes) + " still cached after its eviction");
    }
    dram_check_now(env, {line}, ("payload write " + std::to_string(offset) + " cycles after the evicting read").c_str());
  }
  env.note("payload writes around a write-back: %d of 21 reached DRAM after the write-back", evicted_first);
  set_mask(env, 6, 0xFFFF);

  // Fail a header line's fill
  const uint64_t header = w.buffer(buffer++);
  const Counters before = read_counters(env);
  env.ddr.set_error(header, true, env.cycle);
  const Traffic m = mark(env, header);
  TxnPtr t = beat_write(env, 1, header, 2, hint);
  t->expect_resp = kRespOkay;
  if (!alone(env, t)) return;
  env.ddr.set_error(header, false, env.cycle);
  expect_traffic(env, header, m, 1, 1, "partial header line whose fill fails");
  dram_check_now(env, {header}, "partial header line whose fill fails");
  const Counters after = read_counters(env);
  if (after.occupancy[w.part] != before.occupancy[w.part]) env.fault("a header line whose fill failed was installed");
  const ErrLog log = read_err_log(env);
  if (!log.valid() || log.kind() != kKindMemRead || log.addr != header * kLineBytes) {
    env.fault("fill error of a header line logged as " + describe(log));
  }
  clear_err_log(env);
  must_write(env, reg::kStashCfg, (1u << 4) | (1u << 16), "STASH0_CFG off");
  env.readback();
}

// Retention while CAR is live, one slice with ways 0 and 1 locked. A line of a partition
// whose mask holds ways 0 to 2 is retained in way 2 only. A dirty line of a partition whose
// mask was narrowed to the locked ways after it was installed is chosen as a victim by
// another partition: no way qualifies at its destination, so it is evicted and written
// back, and its pointer count is returned.
void test_car_retention(Env& env) {
  const int ways = 2;
  end_check_options().audit_required = true;
  if (!bring_up(env, true, 0)) return;
  if (!backdoor_present()) {
    env.fault("the test reads the slice through the backdoor, which this build lacks");
    return;
  }
  const uint64_t base = 0x10000000ULL;
  const uint64_t size = static_cast<uint64_t>(ways) * kWay;
  must_write(env, reg::kCarCtrl, static_cast<uint32_t>(ways) | (3u << 12), "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, base, "CAR_BASE");
  const uint64_t enter = env.cycle;
  env.model.pin(enter);
  if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return;
  if (!maint_wait(env, "CAR entry")) return;
  env.model.unpin(enter);
  const LineData zero{};
  for (uint64_t a = base; a < base + size; a += kLineBytes) env.model.set_line(a / kLineBytes, zero);
  env.model.car_live(base, size, env.cycle);
  must_write(env, reg::kCtrl, ctrl_word(0, false, true, false), "CTRL with retention");
  set_mask(env, 1, 0x0007);
  set_mask(env, 2, 0x0008);
  set_mask(env, 4, 0x0008);
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 100;
  env.run(kSweepIdle);

  // Retain a line past the locks
  const int home1 = 40;
  const uint64_t line1 = line_in(0, 0, home1, 0x100);
  if (!one_access(env, env.write(0, line1 * kLineBytes, 3, 4, kBurstIncr, -1, 1))) return;
  if (!one_access(env, env.read(1, line_in(0, 0, home1, 0x101) * kLineBytes, 3, 4, kBurstIncr, -1, 1))) return;
  int dest = -1;
  int way = -1;
  if (!find_retained(0, line1, &dest, &way)) {
    env.fault("setup: line " + hex(line1 * kLineBytes) + " was not retained");
    return;
  }
  env.note("partition 1 line %s retained in set %d way %d", hex(line1 * kLineBytes).c_str(), dest, way);
  if (way != 2) env.fault("a retained line of a mask of ways 0 to 2 went to way " + std::to_string(way) + ", not way 2");

  // Retain a control line
  set_mask(env, 5, 0x0010);
  set_mask(env, 6, 0x0010);
  const int home3 = 80;
  const uint64_t line3 = line_in(0, 0, home3, 0x100);
  if (!one_access(env, env.write(2, line3 * kLineBytes, 3, 4, kBurstIncr, -1, 5))) return;
  if (!one_access(env, env.read(4, line_in(0, 0, home3, 0x101) * kLineBytes, 3, 4, kBurstIncr, -1, 6))) return;
  if (!find_retained(0, line3, &dest, &way)) {
    env.fault("setup: the control line " + hex(line3 * kLineBytes) + " was not retained");
    return;
  }
  env.note("control: partition 5 line %s retained in set %d way %d", hex(line3 * kLineBytes).c_str(), dest, way);

  // Evict a line with no way left
  const int home2 = 60;
  const uint64_t line2 = line_in(0, 0, home2, 0x100);
  if (!one_access(env, env.write(2, line2 * kLineBytes, 3, 4, kBurstIncr, -1, 2))) return;
  set_mask(env, 2, 0x0003);
  const uint32_t inserts = env.apb_read(reg::kCntRetInserts);
  const Traffic m = mark(env, line2);
  if (!one_access(env, env.read(4, line_in(0, 0, home2, 0x101) * kLineBytes, 3, 4, kBurstIncr, -1, 4))) return;
  expect_traffic(env, line2, m, 0, 1, "dirty victim with no qualifying way at its destination");
  if (copies_of(0, line2, {}) != 0 || find_retained(0, line2, &dest, &way)) {
    env.fault("line " + hex(line2 * kLineBytes) + " kept a copy though no way of its mask is unlocked");
  }
  if (live_pointers(0, home2) != 0) env.fault("set " + std::to_string(home2) + " keeps a pointer with no line retained");
  if (env.apb_read(reg::kCntRetInserts) != inserts) env.fault("CNT_RET_INSERTS counted a retention that found no way");
  dram_check_now(env, {line2}, "dirty victim with no qualifying way at its destination");

  // Read back every line
  for (uint64_t a = base; a < base + size; a += 37 * kLineBytes) env.read(static_cast<int>((a >> 6) % kNumPorts), a);
  if (!env.drain()) return;
  for (int part : {2, 5, 6}) set_mask(env, part, 0xFFFF);
  env.readback();
}

// Five ports of random 64-byte read hits at 16-byte aligned addresses, so that three in four
// span two lines. The target's "64-byte read hits" may mean line reads only, so the share of
// R beats is reported, not checked.
void test_hit_bandwidth_unaligned(Env& env) {
  if (!bring_up(env, true, 2)) return;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 2049; i++) lines.push_back(0x60000 + static_cast<uint64_t>(i));
  warm(env, 0, lines);
  const uint64_t reads = env.ddr.reads;
  for (int i = 0; i < 1600; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t line = lines[env.rng() % (lines.size() - 1)];
      // Stay inside the 4 KiB page
      const uint64_t offset = (line * kLineBytes) % 4096 == 4096 - kLineBytes ? 0 : 16 * (env.rng() % 4);
      env.read(p, line * kLineBytes + offset, 3, 4, kBurstIncr);
    }
  }
  env.run(500);
  std::vector<uint64_t> start;
  for (auto& bfm : env.port) start.push_back(bfm->r_beats());
  const uint64_t window = 4000;
  env.run(window);
  double worst = 1.0;
  for (int p = 0; p < kNumPorts; p++) {
    worst = std::min(worst, static_cast<double>(env.port[p]->r_beats() - start[p]) / window);
  }
  printf("MEASURE five ports of 64-byte read hits at 16-byte aligned addresses: worst port %.1f%% of R beats "
         "(line reads must reach 90%%)\n",
         100.0 * worst);
  if (!env.drain()) return;
  if (env.ddr.reads != reads) env.fault("a read of a cached line reached memory");
}

// Stash traffic beside maintenance. Each radio fills the header and payload lines of eight
// buffers, then a command on the windows' partition (clean-and-invalidate by partition, odd
// seeds) or on the first buffers' range (clean-and-invalidate by range, even seeds) runs
// while the radios fill the next buffers and port 0 reads them. At MAINT_DONE the earlier
// header lines must be in DRAM and no longer cached.
void test_stash_maint(Env& env) {
  const int slices_log2 = 2;
  const bool by_part = env.seed % 2 == 1;
  if (!bring_up(env, true, slices_log2)) return;
  const int part = 6;
  std::array<Window, 3> win;
  for (int r = 0; r < 3; r++) {
    win[r].base = 0x60000000ULL + 0x1000000ULL * static_cast<uint64_t>(r);
    win[r].size_code = 0;
    win[r].buf = 2048;
    win[r].hdr = 4;
    win[r].bufs = 64;
    win[r].part = part;
    win[r].enabled = true;
    program_window(env, r, win[r]);
  }

  // Write every line of buffers first to last, partial or whole, on each radio
  auto fill = [&](int first, int last) {
    for (int b = first; b <= last; b++) {
      for (int r = 0; r < 3; r++) {
        for (uint64_t line = win[r].buffer(b); line < win[r].buffer(b + 1); line++) {
          if (env.rng() % 2) {
            env.write(1 + r, line * kLineBytes, 3, 4, kBurstIncr, -1, 8);
          } else {
            beat_write(env, 1 + r, line, static_cast<int>(env.rng() % 4), 8);
          }
        }
      }
    }
  };
  fill(0, 7);
  if (!env.drain()) return;
  std::vector<uint64_t> headers;
  for (int r = 0; r < 3; r++) {
    for (int b = 0; b < 8; b++) {
      for (int h = 0; h < win[r].hdr; h++) headers.push_back(win[r].buffer(b) + static_cast<uint64_t>(h));
    }
  }
  const int64_t cached = read_counters(env).occupancy[part];
  env.note("%zu header lines written, %lld lines of partition %d cached", headers.size(),
           static_cast<long long>(cached), part);
  if (cached != static_cast<int64_t>(headers.size())) {
    env.fault("CNT_OCCUPANCY" + std::to_string(part) + " reads " + std::to_string(cached) + ", expected " +
              std::to_string(headers.size()));
  }

  // Start the command and keep the radios streaming into later buffers
  MaintOp op;
  op.op = kOpCleanInval;
  if (by_part) {
    op.scope = kScopePart;
    op.part = part;
  } else {
    op.scope = kScopeRange;
    op.first = win[0].base;
    op.last = win[2].base + 8 * win[2].buf - 1;
  }
  env.note("clean-and-invalidate by %s under stash traffic", by_part ? "partition" : "range");
  const uint64_t start = maint_begin(env, op);
  int next = 8;
  const uint64_t done = maint_wait(env, "clean-and-invalidate under stash traffic", [&] {
    if (next < 24 && !any_port_busy(env)) {
      fill(next, next);
      for (int r = 0; r < 3; r++) env.read(0, win[r].buffer(next) * kLineBytes, 3, 4, kBurstIncr);
      next++;
    }
  });
  env.model.unpin(start);
  if (!done) return;
  env.note("done after %llu cycles, %d more buffers written meanwhile",
           static_cast<unsigned long long>(done - start), next - 8);
  if (!env.drain()) return;

  // Check the earlier header lines
  const int bad = dram_check_between(env, headers, start, done, "header line covered by the command");
  int left = 0;
  for (uint64_t line : headers) left += home_way(slice_of(line, slices_log2), line) >= 0;
  if (left) env.fault(std::to_string(left) + " header lines written before the command stayed cached");
  env.note("%zu header lines checked in DRAM, %d bad bytes", headers.size(), bad);
  for (int r = 0; r < 3; r++) {
    must_write(env, reg::kStashCfg + reg::kStashStride * r, (1u << 4) | (1u << 16), "STASHr_CFG off");
  }
  for (size_t i = 0; i < headers.size(); i++) {
    env.read(static_cast<int>(i % kNumPorts), headers[i] * kLineBytes, 3, 4, kBurstIncr);
  }
  env.drain();
}

TestRegistrar reg_high_address("release_high_address", test_high_address);
TestRegistrar reg_stash_maint("release_stash_maint", test_stash_maint);
TestRegistrar reg_hit_bandwidth_unaligned("release_hit_bandwidth_unaligned", test_hit_bandwidth_unaligned);
TestRegistrar reg_car_retention("release_car_retention", test_car_retention);
TestRegistrar reg_payload_races("release_payload_races", test_payload_races);
TestRegistrar reg_refused_order("release_refused_order", test_refused_order);
TestRegistrar reg_hit_latency_kinds("release_hit_latency_kinds", test_hit_latency_kinds);
TestRegistrar reg_car_maint("release_car_maint", test_car_maint);
TestRegistrar reg_part_maint_retained("release_part_maint_retained", test_part_maint_retained);
TestRegistrar reg_full_lines("release_full_lines", test_full_lines);
TestRegistrar reg_not_ready("release_not_ready", test_not_ready);
TestRegistrar reg_stash_edges("release_stash_edges", test_stash_edges);
TestRegistrar reg_disabled_hits("release_disabled_hits", test_disabled_hits);
TestRegistrar reg_reset_registers("release_reset_registers", test_reset_registers);
TestRegistrar reg_car_edges("release_car_edges", test_car_edges);

}  // namespace
