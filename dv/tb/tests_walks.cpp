// Short maintenance walks and counter limits

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "axi_util.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kSets = 512;
constexpr uint32_t kCountMax = 0xFFFF;
// Hits to count, past 16 bits
constexpr uint64_t kHitsGoal = (1ULL << 16) + 1500;

const char* const kOpNames[] = {"", "clean", "invalidate", "clean-and-invalidate"};

std::string hex(uint64_t value) {
  char buf[24];
  snprintf(buf, sizeof(buf), "%010llx", static_cast<unsigned long long>(value));
  return buf;
}

void expect_count(Env& env, uint16_t addr, int64_t want, const std::string& what) {
  const int64_t got = env.apb_read(addr);
  if (got == want) return;
  env.fault(what + " reads " + std::to_string(got) + ", expected " + std::to_string(want));
}

// A line placed by the test, its partition and whether it was written
struct Placed {
  uint64_t line = 0;
  int part = 0;
  bool dirty = false;
};

// Reads each line once and checks which of them reached memory
void expect_fetches(Env& env, const std::vector<Placed>& lines, const std::vector<bool>& fetched,
                    const std::string& what) {
  std::vector<uint64_t> before;
  for (const Placed& p : lines) before.push_back(reads_of(env, p.line));
  for (size_t i = 0; i < lines.size(); i++) {
    TxnPtr t = env.read(static_cast<int>(i % kNumPorts), lines[i].line * kLineBytes, 3, 4,
                        kBurstIncr, -1, static_cast<uint8_t>(lines[i].part));
    t->expect_resp = kRespOkay;
  }
  if (!env.drain()) return;
  for (size_t i = 0; i < lines.size(); i++) {
    const bool got = reads_of(env, lines[i].line) != before[i];
    if (got == fetched[i]) continue;
    env.fault(what + ": line " + hex(lines[i].line * kLineBytes) + " of partition " +
              std::to_string(lines[i].part) + (fetched[i] ? " hit, expected a miss" : " missed, expected a hit"));
  }
}

// Partition and set/way commands on one slice, their operation chosen by the seed
void test_walk_part_setway(Env& env) {
  static const int kOps[] = {kOpInval, kOpClean, kOpCleanInval};
  const int op = kOps[(env.seed - 1) % 3];
  const int slices_log2 = 0;
  if (!bring_up(env, true, slices_log2)) return;
  const int target = 2 + static_cast<int>(env.rng() % 3);
  const int bystander = 6;

  // Place lines of two partitions in consecutive sets, two of every four written
  const uint64_t first = 0x30000 + (env.rng() % 64) * kSets;
  std::vector<Placed> placed;
  for (int i = 0; i < 24; i++) {
    Placed p;
    p.line = first + static_cast<uint64_t>(i);
    p.part = (i % 2) ? target : bystander;
    p.dirty = (i / 2) % 2 == 0;
    placed.push_back(p);
  }

  // Fill one set of the bystander for the set/way command
  const int setway_set = 400 + static_cast<int>(env.rng() % 64);
  std::vector<Placed> column;
  for (int i = 0; i < 3; i++) {
    Placed p;
    p.line = line_in(slices_log2, 0, setway_set, 0x700 + 0x40 * static_cast<uint64_t>(i));
    p.part = bystander;
    p.dirty = i != 2;
    column.push_back(p);
  }
  std::vector<Placed> all = placed;
  all.insert(all.end(), column.begin(), column.end());
  for (size_t i = 0; i < all.size(); i++) {
    const int port = static_cast<int>(i % kNumPorts);
    const uint8_t user = static_cast<uint8_t>(all[i].part);
    if (all[i].dirty) {
      env.write(port, all[i].line * kLineBytes, 3, 4, kBurstIncr, -1, user);
    } else {
      env.read(port, all[i].line * kLineBytes, 3, 4, kBurstIncr, -1, user);
    }
  }
  if (!env.drain()) return;
  int64_t held_target = 0;
  int64_t held_bystander = 0;
  for (const Placed& p : all) (p.part == target ? held_target : held_bystander)++;
  expect_count(env, reg::kCntOccupancy0 + reg::kCntStride * target, held_target,
               "CNT_OCCUPANCY of the target partition after the fill");
  expect_count(env, reg::kCntOccupancy0 + reg::kCntStride * bystander, held_bystander,
               "CNT_OCCUPANCY of the bystander after the fill");

  // Set/way command on a dirty line of the column
  const Placed& victim = column[0];
  const int way = home_way(0, victim.line);
  if (way < 0) {
    env.fault("setup: line " + hex(victim.line * kLineBytes) + " is not in its home set");
    return;
  }
  env.note("set/way %s of set %d way %d", kOpNames[op], setway_set, way);
  const LineData old_victim = env.ddr.read_line(victim.line);
  size_t log = env.ddr.write_log.size();
  MaintOp setway;
  setway.op = op;
  setway.scope = kScopeSetWay;
  setway.set = setway_set;
  setway.way = way;
  const uint64_t setway_start = maint_begin(env, setway);
  if (!(env.apb_read(reg::kStatus) & reg::kStatusMaintBusy)) env.fault("STATUS.MAINT_BUSY clear after a set/way start");
  const uint64_t setway_done = maint_wait(env, "set/way command");
  if (!setway_done) return;
  if (op & kOpClean) {
    dram_check_between(env, {victim.line}, setway_start, setway_done, "at MAINT_DONE of the set/way command");
  } else if (env.ddr.read_line(victim.line) != old_victim) {
    env.fault("set/way invalidate wrote its dirty line back");
  }
  env.model.unpin(setway_start);
  const int written = writes_of(env, victim.line, log);
  if (written != ((op & kOpClean) ? 1 : 0)) {
    env.fault("set/way " + std::string(kOpNames[op]) + " wrote its line " + std::to_string(written) + " times");
  }
  for (size_t i = 1; i < column.size(); i++) {
    if (writes_of(env, column[i].line, log)) env.fault("set/way command wrote back a line of another way");
  }
  const bool setway_drops = op & kOpInval;
  if (op == kOpInval) env.model.set_line(victim.line, old_victim);
  expect_count(env, reg::kCntOccupancy0 + reg::kCntStride * bystander, held_bystander - (setway_drops ? 1 : 0),
               "CNT_OCCUPANCY of the bystander after the set/way command");

  // Read the column back, which installs a dropped line again
  expect_fetches(env, column, {setway_drops, false, false}, "after the set/way command");

  // Partition command on the target partition
  std::map<uint64_t, LineData> old_data;
  for (const Placed& p : placed) old_data[p.line] = env.ddr.read_line(p.line);
  log = env.ddr.write_log.size();
  MaintOp part_op;
  part_op.op = op;
  part_op.scope = kScopePart;
  part_op.part = target;
  env.note("%s of partition %d", kOpNames[op], target);
  const uint64_t part_start = maint_begin(env, part_op);
  const uint64_t part_done = maint_wait(env, "partition command");
  if (!part_done) return;
  std::vector<uint64_t> target_lines;
  for (const Placed& p : placed) {
    if (p.part == target) target_lines.push_back(p.line);
  }
  if (op & kOpClean) {
    dram_check_between(env, target_lines, part_start, part_done, "at MAINT_DONE of the partition command");
  }
  env.model.unpin(part_start);
  for (const Placed& p : placed) {
    const int want = (p.part == target && p.dirty && (op & kOpClean)) ? 1 : 0;
    const int got = writes_of(env, p.line, log);
    if (got == want) continue;
    env.fault("partition " + std::string(kOpNames[op]) + " wrote line " + hex(p.line * kLineBytes) + " of partition " +
              std::to_string(p.part) + " " + std::to_string(got) + " times, expected " + std::to_string(want));
  }
  std::vector<bool> fetched;
  for (const Placed& p : placed) {
    const bool dropped = p.part == target && (op & kOpInval);
    if (dropped && op == kOpInval) env.model.set_line(p.line, old_data[p.line]);
    fetched.push_back(dropped);
  }
  expect_count(env, reg::kCntOccupancy0 + reg::kCntStride * target, (op & kOpInval) ? 0 : held_target,
               "CNT_OCCUPANCY of the target partition after its command");
  expect_count(env, reg::kCntOccupancy0 + reg::kCntStride * bystander, held_bystander,
               "CNT_OCCUPANCY of the bystander after the partition command");
  expect_fetches(env, placed, fetched, "after the partition command");
  expect_count(env, reg::kCntOccupancy0 + reg::kCntStride * target, held_target,
               "CNT_OCCUPANCY of the target partition after the read-back");

  // Clean and invalidate what is left by ranges
  MaintOp range;
  range.op = kOpCleanInval;
  range.scope = kScopeRange;
  range.first = first * kLineBytes;
  range.last = (first + placed.size()) * kLineBytes - 1;
  if (!maint_run(env, range, "range clean-and-invalidate of the placed lines").second) return;
  std::vector<uint64_t> lines;
  for (const Placed& p : all) lines.push_back(p.line);
  std::vector<uint64_t> column_lines;
  for (const Placed& p : column) column_lines.push_back(p.line);
  flush_lines(env, column_lines, "range clean-and-invalidate of the set/way column");
  for (int part = 0; part < kParts; part++) {
    expect_count(env, reg::kCntOccupancy0 + reg::kCntStride * part, 0,
                 "CNT_OCCUPANCY" + std::to_string(part) + " after the final ranges");
  }
  const int bad = dram_check_now(env, lines, "after the final ranges");
  env.note("DRAM checked: %zu lines, %d bad bytes", lines.size(), bad);
}

// CNT_HITS past 16 bits and ERR_COUNT.CORRECTED up to saturation, four slices
void test_walk_count_limits(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;

  // Plant two corrected words in the low row of one line per slice
  std::array<uint64_t, 4> flawed{};
  for (int h = 0; h < 4; h++) {
    flawed[h] = line_in(slices_log2, h, 64 + 8 * h, 0x300 + env.rng() % 0x400);
    arm_injection(env, h, false, row_bit(0, static_cast<int>(env.rng() % 72)),
                  row_bit(1, static_cast<int>(env.rng() % 72)), true);
    TxnPtr t = env.write(0, flawed[h] * kLineBytes, 3, 4, kBurstIncr);
    if (!env.wait_done(t)) return;
    if (!injection_done(env, 64)) {
      env.fault("ERR_INJ.ARM still set after the install of " + hex(flawed[h] * kLineBytes));
      return;
    }
  }

  // Cache write targets in the other banks of each slice
  std::vector<uint64_t> plain;
  for (int h = 0; h < 4; h++) {
    for (int k = 1; k < 4; k++) {
      plain.push_back(line_in(slices_log2, h, 64 + 8 * h + 2 * k, 0x900 + env.rng() % 0x400));
    }
  }
  for (size_t i = 0; i < plain.size(); i++) env.write(static_cast<int>(i % kNumPorts), plain[i] * kLineBytes);
  if (!env.drain()) return;
  clear_err_log(env);
  must_write(env, reg::kCntClear, 1, "CNT_CLEAR");
  expect_count(env, reg::kCntHits0, 0, "CNT_HITS0 after CNT_CLEAR");

  // Run hits in chunks: one-beat reads of the flawed words beside whole-line writes, which read
  // nothing from the data array
  uint64_t reads = 0;
  uint64_t writes = 0;
  int chunk = 0;
  while ((reads + writes < kHitsGoal || 2 * reads < kCountMax + 2000) && !env.hung) {
    for (int k = 0; k < 300; k++) {
      for (int p = 0; p < kNumPorts; p++) {
        TxnPtr r = env.read(p, flawed[(k + p) % 4] * kLineBytes, 0, 4, kBurstIncr);
        r->expect_resp = kRespOkay;
        reads++;
        if (k % 3 == 2) continue;
        env.write(p, plain[(k * kNumPorts + p) % plain.size()] * kLineBytes);
        writes++;
      }
    }
    if (!env.drain()) return;
    const uint32_t count = env.apb_read(reg::kErrCount);
    const uint32_t corrected = static_cast<uint32_t>(std::min<uint64_t>(2 * reads, kCountMax));
    const int64_t hits = env.apb_read(reg::kCntHits0);
    if (chunk++ % 8 == 0) {
      env.note("%llu reads, %llu writes: ERR_COUNT %08x, CNT_HITS0 %lld", static_cast<unsigned long long>(reads),
               static_cast<unsigned long long>(writes), count, static_cast<long long>(hits));
    }
    if (count != corrected || hits != static_cast<int64_t>(reads + writes)) {
      char buf[240];
      snprintf(buf, sizeof(buf),
               "after %llu reads and %llu writes: ERR_COUNT %08x, expected %08x; CNT_HITS0 %lld, expected %llu",
               static_cast<unsigned long long>(reads), static_cast<unsigned long long>(writes), count,
               corrected, static_cast<long long>(hits), static_cast<unsigned long long>(reads + writes));
      env.fault(buf);
      return;
    }
  }
  env.note("done: %llu reads, %llu writes", static_cast<unsigned long long>(reads),
           static_cast<unsigned long long>(writes));
  expect_count(env, reg::kCntMisses0, 0, "CNT_MISSES0 after the hits");
  if (read_err_log(env).valid()) env.fault("corrected words were logged");
  expect_irq_err(env, false, "after corrected words only");

  // Clear both counts
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
  expect_err_counts(env, "after clearing a saturated count", 0, 0);
  must_write(env, reg::kCntClear, 1, "CNT_CLEAR");
  expect_count(env, reg::kCntHits0, 0, "CNT_HITS0 after CNT_CLEAR");

  // Write everything back
  std::vector<uint64_t> lines(flawed.begin(), flawed.end());
  lines.insert(lines.end(), plain.begin(), plain.end());
  flush_lines(env, lines, "final ranges");
  expect_count(env, reg::kCntOccupancy0, 0, "CNT_OCCUPANCY0 after the final ranges");
}

TestRegistrar reg_walk_part_setway("walk_part_setway", test_walk_part_setway);
TestRegistrar reg_walk_count_limits("walk_count_limits", test_walk_count_limits);

}  // namespace
