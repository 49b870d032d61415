// Slice stress tests

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

uint32_t random_mask(Env& env) {
  switch (env.rng() % 5) {
    case 0:
      return 1u << (env.rng() % kScWays);
    case 1:
      return (1u << (env.rng() % kScWays)) | (1u << (env.rng() % kScWays));
    case 2:
      return 0xFFFF;
    case 3:
      return 0xFFu << (8 * (env.rng() % 2));
    default: {
      const uint32_t mask = static_cast<uint32_t>(env.rng() & 0xFFFF);
      return mask ? mask : 0x8000;
    }
  }
}

void restore_masks(Env& env) {
  for (int part = 0; part < 8; part++) set_mask(env, part, 0xFFFF);
}

void port_pressure(Env& env, int gap, int stall, int w_first) {
  for (auto& bfm : env.port) {
    bfm->knobs.ar_gap = gap;
    bfm->knobs.aw_gap = gap;
    bfm->knobs.w_gap = gap;
    bfm->knobs.r_stall = stall;
    bfm->knobs.b_stall = stall;
    bfm->knobs.w_first = w_first;
  }
}

void set_latency(Env& env, int low, int high) {
  env.ddr.knobs.lat_min = low;
  env.ddr.knobs.lat_max = high;
}

// Run until every port is idle, calling `poke` every period_min to period_max cycles
template <typename Poke>
void run_poking(Env& env, int period_min, int period_max, Poke poke) {
  while (!env.hung && any_port_busy(env)) {
    env.run(period_min + env.rng() % (period_max - period_min + 1));
    if (any_port_busy(env)) poke();
  }
}

void report_traffic(Env& env) {
  bool err = false;
  const uint32_t inserts = env.apb_read(reg::kCntRetInserts, &err);
  const uint32_t ret_hits = env.apb_read(reg::kCntRetHits, &err);
  env.note("%llu reads and %llu writes done, %llu memory reads and %llu memory writes, "
           "%u lines retained, %u retained hits%s",
           static_cast<unsigned long long>(env.reads_done),
           static_cast<unsigned long long>(env.writes_done),
           static_cast<unsigned long long>(env.ddr.reads),
           static_cast<unsigned long long>(env.ddr.writes), inserts, ret_hits,
           err ? " (PSLVERR)" : "");
}

// The retention counters must have moved, or the traffic missed its aim
void expect_retention(Env& env, const char* what) {
  const uint32_t inserts = env.apb_read(reg::kCntRetInserts);
  const uint32_t ret_hits = env.apb_read(reg::kCntRetHits);
  if (inserts != 0 && ret_hits != 0) return;
  char buf[160];
  snprintf(buf, sizeof(buf), "%s: %u lines retained and %u retained hits: the test lost its aim",
           what, inserts, ret_hits);
  env.fault(buf);
}

// Occupancy counters against the valid lines the backdoor finds in the idle block
void check_occupancy(Env& env, int slices_log2, const char* when) {
  if (!backdoor_present() || !env.drain()) return;
  std::array<uint32_t, 8> held{};
  for (const HeldLine& h : held_lines(slices_log2)) {
    if (h.part >= 0 && h.part < 8) held[h.part]++;
  }
  for (int part = 0; part < 8; part++) {
    const uint32_t count = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * part);
    if (count == held[part]) continue;
    char buf[160];
    snprintf(buf, sizeof(buf), "%s: CNT_OCCUPANCY%d reads %u, the slices hold %u lines of it", when,
             part, count, held[part]);
    env.fault(buf);
  }
}

// Reset and enable; with retention on the end audit needs the backdoor
bool stress_bring_up(Env& env, int slices_log2, bool plru, bool retain, bool parallel) {
  end_check_options().audit_required = retain;
  if (!bring_up(env, true, slices_log2)) return false;
  if (!must_write(env, reg::kCtrl, ctrl_word(slices_log2, plru, retain, parallel), "CTRL")) {
    return false;
  }
  env.note("%d slices, %s, retention %s, %s probes", 1 << slices_log2, plru ? "PLRU" : "SRRIP",
           retain ? "on" : "off", parallel ? "parallel" : "serial");
  return true;
}

// Tests

// All five ports on three sets of one slice, four phases of memory latency and probe mode,
// masks rewritten under traffic
void test_stress_same_set(Env& env) {
  static const int kSlicesLog2[] = {2, 0, 1};
  const int slices_log2 = kSlicesLog2[(env.seed - 1) % 3];
  const bool plru = env.seed % 3 == 0;
  if (!stress_bring_up(env, slices_log2, plru, true, false)) return;
  end_check_options().masks_stable = false;
  const int slice = static_cast<int>(env.rng() % (1u << slices_log2));
  const int home = 40 + static_cast<int>(env.seed % 8) * 3;

  // Two sets of one bank and a neighbour, overlapping lines of every kind of access
  std::vector<uint64_t> pool = slice_set_lines(slices_log2, slice, home, 36, 1);
  for (uint64_t line : slice_set_lines(slices_log2, slice, home + 8, 20, 1)) pool.push_back(line);
  for (uint64_t line : slice_set_lines(slices_log2, slice, home + 1, 8, 1)) pool.push_back(line);
  env.note("%zu lines in sets %d, %d and %d of slice %d", pool.size(), home, home + 8, home + 1,
           slice);
  port_pressure(env, 10, 40, 20);
  env.ddr.knobs.ar_stall = 20;
  env.ddr.knobs.aw_stall = 20;
  env.ddr.knobs.w_stall = 20;
  env.ddr.knobs.interleave = true;

  struct Phase {
    int latency;
    bool parallel;
  };
  static const Phase kPhases[] = {{60, false}, {300, true}, {60, true}, {300, false}};
  const LineMix mix;
  int mask_writes = 0;
  for (int k = 0; k < 8 && !env.hung; k++) {
    const Phase& phase = kPhases[(k + env.seed) % 4];
    set_latency(env, phase.latency, phase.latency + phase.latency / 5);
    const int stall = k < 4 ? 40 : 80;
    port_pressure(env, 10, stall, 20);
    must_write(env, reg::kCtrl, ctrl_word(slices_log2, plru, true, phase.parallel), "CTRL");
    env.note("phase %d: memory latency %d, %s probes, R and B stalled %d%% of cycles", k,
             phase.latency, phase.parallel ? "parallel" : "serial", stall);
    for (int i = 0; i < 150; i++) {
      for (int p = 0; p < kNumPorts; p++) {
        line_txn(env, p, pool[env.rng() % pool.size()], static_cast<uint8_t>(env.rng() % 4), mix);
      }
    }
    bool policy = plru;
    run_poking(env, 40, 200, [&] {
      set_mask(env, static_cast<int>(env.rng() % 4), random_mask(env));
      mask_writes++;
      if (env.rng() % 8 != 0) return;
      policy = !policy;
      must_write(env, reg::kCtrl, ctrl_word(slices_log2, policy, true, phase.parallel), "CTRL");
    });
  }
  if (!env.drain()) return;
  env.note("%d mask writes under traffic", mask_writes);
  report_traffic(env);
  expect_retention(env, "same-set traffic");
  env.readback();
  audit_invariants(env, "after the traffic");
  check_occupancy(env, slices_log2, "after the traffic");
  restore_masks(env);
  clean_invalidate_all(env);
}

// Retained copies of ways: (slice, set, way) to (source, dirty)
using RetainedWays = std::map<std::tuple<int, int, int>, std::pair<int, bool>>;

RetainedWays retained_ways(int slices_log2) {
  RetainedWays out;
  for (const HeldLine& h : held_lines(slices_log2)) {
    if (h.retained) out[{h.slice, h.set, h.way}] = {h.source, h.dirty};
  }
  return out;
}

// A few hot sets retain, probe and displace each other's lines while SC_CFG changes
void test_stress_retention_churn(Env& env) {
  const int slices_log2 = env.seed == 2 ? 2 : 0;
  const bool parallel = env.seed != 1;
  const bool plru = env.seed == 3;
  if (!stress_bring_up(env, slices_log2, plru, true, parallel)) return;
  if (!backdoor_present()) {
    env.fault("the test reads the slices through the backdoor, which this build lacks");
    return;
  }
  port_pressure(env, 10, 25, 10);
  set_latency(env, 60, 200);
  env.ddr.knobs.interleave = true;

  // Hot sets in every enabled slice, and lines of the lowest sets, where retained lines go
  static const int kHot[] = {100, 165, 230, 295, 361};
  std::vector<uint64_t> hot;
  std::vector<uint64_t> low;
  for (int slice = 0; slice < (1 << slices_log2); slice++) {
    for (int set : kHot) {
      for (uint64_t line : slice_set_lines(slices_log2, slice, set, 40, 1)) hot.push_back(line);
    }
    for (int set = 0; set < 6; set++) {
      for (uint64_t line : slice_set_lines(slices_log2, slice, set, 3, 0x100)) low.push_back(line);
    }
  }
  env.note("%zu hot lines in %zu sets per slice, %zu lines of the lowest sets", hot.size(),
           sizeof(kHot) / sizeof(kHot[0]), low.size());

  // Limits lowered to zero and raised again, ALPHA from 0 to 63
  static const int kLimits[] = {4, 2, 0, 1, 4, 3, 0, 2, 4};
  int cfg_writes = 0;
  LineMix mix;
  mix.full_write = 20;
  mix.partial_write = 30;
  RetainedWays before;
  int displaced = 0;
  int shared = 0;
  for (int round = 0; round < 8 && !env.hung; round++) {
    for (int i = 0; i < 150; i++) {
      for (int p = 0; p < kNumPorts; p++) {
        const bool to_low = round >= 2 && env.rng() % 8 == 0;
        const uint64_t line = to_low ? low[env.rng() % low.size()] : hot[env.rng() % hot.size()];
        line_txn(env, p, line, static_cast<uint8_t>(env.rng() % 2), mix);
      }
    }
    run_poking(env, 80, 300, [&] {
      const int limit = kLimits[cfg_writes % 9];
      const uint32_t alpha = (cfg_writes % 5 == 0) ? (cfg_writes % 10 == 0 ? 0 : 63)
                                                   : static_cast<uint32_t>(env.rng() % 64);
      must_write(env, reg::kScCfg, alpha | (static_cast<uint32_t>(limit) << 8), "SC_CFG");
      cfg_writes++;
    });
    if (!env.drain()) return;
    audit_invariants(env, "after a round");
    check_occupancy(env, slices_log2, "after a round");

    // Ways whose dirty retained line of one source now hold a line of another source
    const RetainedWays now = retained_ways(slices_log2);
    for (const auto& [where, held] : now) {
      auto it = before.find(where);
      if (it != before.end() && it->second.second && it->second.first != held.first) displaced++;
    }
    std::map<std::pair<int, int>, std::set<int>> sources;
    for (const auto& [where, held] : now) {
      sources[{std::get<0>(where), std::get<1>(where)}].insert(held.first);
    }
    for (const auto& [dest, from] : sources) shared += from.size() > 1 ? 1 : 0;
    env.note("round %d: %zu retained lines, %d SC_CFG writes so far", round, now.size(),
             cfg_writes);
    before = now;
  }
  must_write(env, reg::kScCfg, 13u | (4u << 8), "SC_CFG");
  report_traffic(env);
  env.note("%d ways where a dirty retained line gave way to a line of another source, %d "
           "destinations holding lines of two sources",
           displaced, shared);
  expect_retention(env, "retention churn");
  if (displaced == 0 && !env.hung) {
    env.fault("no dirty retained line was seen displaced by another source: the test lost its aim");
  }
  env.readback();
  clean_invalidate_all(env);
}

// Lines of the pool between two addresses, inclusive
std::vector<uint64_t> lines_between(const std::vector<uint64_t>& pool, uint64_t first,
                                    uint64_t last) {
  std::vector<uint64_t> out;
  for (uint64_t line : pool) {
    if (line >= first && line <= last) out.push_back(line);
  }
  return out;
}

void push_lines(Env& env, const std::vector<uint64_t>& lines, int per_port, const LineMix& mix,
                int ports = kAllPorts) {
  if (lines.empty()) return;
  for (int i = 0; i < per_port; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      if ((ports >> p) & 1) {
        line_txn(env, p, lines[env.rng() % lines.size()], static_cast<uint8_t>(env.rng() % 4),
                 mix);
      }
    }
  }
}

// Range maintenance under traffic to every pool line; the done guarantee against DRAM
void range_under_traffic(Env& env, const std::vector<uint64_t>& pool, uint64_t first,
                         uint64_t last, int op, const std::set<uint64_t>& skip,
                         const char* what, LineFeeder* extra = nullptr) {
  LineFeeder feeder(env, pool, kAllPorts, 3);
  auto feed = [&] {
    feeder.top_up();
    if (extra) extra->top_up();
  };
  feed();
  env.run(150 + env.rng() % 200);
  MaintOp cmd;
  cmd.op = op;
  cmd.scope = kScopeRange;
  cmd.first = first * kLineBytes + env.rng() % kLineBytes;
  cmd.last = last * kLineBytes + env.rng() % kLineBytes;
  std::vector<uint64_t> scope;
  for (uint64_t line : lines_between(pool, first, last)) {
    if (!skip.count(line)) scope.push_back(line);
  }
  env.note("%s: range of %zu pool lines under traffic", what, scope.size());
  const uint64_t start = maint_begin(env, cmd);
  const uint64_t done = maint_wait(env, what, feed);
  if (!done) return;
  dram_check_between(env, scope, start, done, what);
  env.model.unpin(start);
  env.note("%s done after %llu cycles and %d requests", what,
           static_cast<unsigned long long>(done - start), feeder.pushed);
  env.drain();
}

// Range invalidate while the rest of the pool streams; its own lines stay quiet
void invalidate_under_traffic(Env& env, int slices_log2, const std::vector<uint64_t>& pool,
                              uint64_t first, uint64_t last) {
  const std::vector<uint64_t> scope = lines_between(pool, first, last);
  std::vector<uint64_t> rest;
  for (uint64_t line : pool) {
    if (line < first || line > last) rest.push_back(line);
  }
  if (!env.drain()) return;
  std::map<uint64_t, LineData> dram;
  for (uint64_t line : scope) dram[line] = env.ddr.read_line(line);
  LineFeeder feeder(env, rest, kAllPorts, 3);
  feeder.top_up();
  env.run(100 + env.rng() % 200);
  MaintOp cmd;
  cmd.op = kOpInval;
  cmd.scope = kScopeRange;
  cmd.first = first * kLineBytes;
  cmd.last = last * kLineBytes + kLineBytes - 1;
  env.note("range invalidate of %zu pool lines while %zu others stream", scope.size(), rest.size());
  const uint64_t start = maint_begin(env, cmd);
  const uint64_t done = maint_wait(env, "range invalidate", [&] { feeder.top_up(); });
  if (!done) return;

  // DRAM holds the older image or the data cached at the start, byte by byte
  int bad = 0;
  for (uint64_t line : scope) {
    const LineData now = env.ddr.read_line(line);
    for (int i = 0; i < kLineBytes; i++) {
      if (now[i] == dram[line][i]) continue;
      if (env.model.legal_between(line * kLineBytes + i, start, start).count(now[i])) continue;
      if (bad++ < 4) {
        char buf[160];
        snprintf(buf, sizeof(buf), "range invalidate: DRAM byte %010llx is %02x, neither its "
                 "older value %02x nor the cached one",
                 static_cast<unsigned long long>(line * kLineBytes + i), now[i], dram[line][i]);
        env.fault(buf);
      }
    }
  }
  env.model.unpin(start);
  if (!env.drain()) return;

  // No copy of a line of the scope stays, home or retained
  std::set<uint64_t> in_scope(scope.begin(), scope.end());
  for (const HeldLine& h : held_lines(slices_log2)) {
    if (!in_scope.count(h.line)) continue;
    char buf[160];
    snprintf(buf, sizeof(buf), "line %09llx stays in slice %d set %d way %d%s after the range "
             "invalidate", static_cast<unsigned long long>(h.line), h.slice, h.set, h.way,
             h.retained ? " (retained)" : "");
    env.fault(buf);
  }
  for (uint64_t line : scope) env.model.set_line(line, env.ddr.read_line(line));
}

// Set/way command on a dirty line of one set while the other sets stream
void set_way_under_traffic(Env& env, int slices_log2, const std::vector<uint64_t>& pool, int slice,
                           int set, int op) {
  if (!env.drain()) return;
  const HeldLine* target = nullptr;
  const auto held = held_lines(slices_log2);
  for (const HeldLine& h : held) {
    if (h.slice == slice && h.set == set && h.dirty && !h.retained) target = &h;
  }
  if (target == nullptr) {
    env.note("set/way: no dirty line in set %d of slice %d", set, slice);
    return;
  }
  std::vector<uint64_t> rest;
  for (uint64_t line : pool) {
    if (static_cast<int>(line % kScSets) != set) rest.push_back(line);
  }
  LineFeeder feeder(env, rest, kAllPorts, 3);
  feeder.top_up();
  env.run(100 + env.rng() % 100);
  MaintOp cmd;
  cmd.op = op;
  cmd.scope = kScopeSetWay;
  cmd.slice = slice;
  cmd.set = set;
  cmd.way = target->way;
  const uint64_t line = target->line;
  env.note("set/way %s of way %d of set %d (line %09llx) while other sets stream",
           op == kOpClean ? "clean" : "clean-and-invalidate", target->way, set,
           static_cast<unsigned long long>(line));
  const uint64_t start = maint_begin(env, cmd);
  const uint64_t done = maint_wait(env, "set/way", [&] { feeder.top_up(); });
  if (!done) return;
  dram_check_between(env, {line}, start, done, "set/way");
  env.model.unpin(start);
  if (!env.drain()) return;
  if (op != kOpCleanInval) return;
  for (const HeldLine& h : held_lines(slices_log2)) {
    if (h.line != line) continue;
    env.fault("the line of a set/way clean-and-invalidate stays in the cache");
    break;
  }
}

// Range and set/way maintenance, CAR entry and a keep exit, the five ports on the same sets
void test_stress_maint_mix(Env& env) {
  static const int kSlicesLog2[] = {0, 2, 1};
  const int slices_log2 = kSlicesLog2[(env.seed - 1) % 3];
  const bool parallel = env.seed == 2;
  const bool plru = env.seed == 3;
  if (!stress_bring_up(env, slices_log2, plru, true, parallel)) return;
  if (!backdoor_present()) {
    env.fault("the test reads the slices through the backdoor, which this build lacks");
    return;
  }
  port_pressure(env, 10, 30, 10);
  set_latency(env, 60, 200);
  env.ddr.knobs.interleave = true;
  const int slice = static_cast<int>(env.rng() % (1u << slices_log2));

  // CAR window of one or two ways; the pool starts a few tags below it
  const int car_ways = 1 + static_cast<int>(env.seed % 2);
  const uint64_t car_bytes = static_cast<uint64_t>(car_ways) * (1ULL << slices_log2) * kWay;
  uint64_t align = 1;
  while (align < car_bytes) align <<= 1;
  const uint64_t car_base = (0x8000000ULL + align - 1) / align * align;
  const uint64_t first_tag = (car_base / kWay) - 6;
  const int sets[] = {60 + static_cast<int>(env.seed), 68 + static_cast<int>(env.seed),
                      124 + static_cast<int>(env.seed)};
  std::vector<uint64_t> pool;
  for (int set : sets) {
    for (uint64_t line : slice_set_lines(slices_log2, slice, set, 20, first_tag)) {
      pool.push_back(line);
    }
  }
  std::sort(pool.begin(), pool.end());
  std::set<uint64_t> in_window;
  for (uint64_t line : pool) {
    if (line * kLineBytes >= car_base && line * kLineBytes < car_base + car_bytes) {
      in_window.insert(line);
    }
  }
  env.note("%zu lines in sets %d, %d, %d of slice %d, %zu of them in the CAR window", pool.size(),
           sets[0], sets[1], sets[2], slice, in_window.size());
  const LineMix mix;

  // Warm up, then ranges under traffic
  push_lines(env, pool, 60, mix);
  if (!env.drain()) return;
  const size_t n = pool.size();
  range_under_traffic(env, pool, pool[n / 6], pool[n / 2], kOpClean, {}, "range clean");
  range_under_traffic(env, pool, pool[n / 3], pool[5 * n / 6], kOpCleanInval, {},
                      "range clean-and-invalidate");
  invalidate_under_traffic(env, slices_log2, pool, pool[n / 4], pool[n / 4 + n / 5]);
  push_lines(env, pool, 30, mix);
  set_way_under_traffic(env, slices_log2, pool, slice, sets[0], kOpClean);
  set_way_under_traffic(env, slices_log2, pool, slice, sets[1], kOpCleanInval);
  if (!env.drain() || env.hung) return;

  // An area the size of the window written whole, then cleaned and invalidated under traffic
  const uint64_t dense_base = car_base + 0x1000000;
  std::vector<uint64_t> dense;
  for (uint64_t a = dense_base; a < dense_base + car_bytes; a += kLineBytes) {
    dense.push_back(a / kLineBytes);
  }
  for (size_t i = 0; i < dense.size(); i++) {
    env.write(static_cast<int>(i % kNumPorts), dense[i] * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  }
  if (!env.drain()) return;
  std::vector<uint64_t> with_dense = pool;
  with_dense.insert(with_dense.end(), dense.begin(), dense.end());
  range_under_traffic(env, with_dense, dense.front(), dense.back(), kOpCleanInval, {},
                      "range clean-and-invalidate of a written area");

  // CAR entry with the ports quiet; dirty window lines reach DRAM first
  const uint64_t enter = env.cycle;
  env.model.pin(enter);
  must_write(env, reg::kCarCtrl, static_cast<uint32_t>(car_ways) | (6u << 12), "CAR_CTRL");
  must_write(env, reg::kCarBaseLo, static_cast<uint32_t>(car_base), "CAR_BASE_LO");
  must_write(env, reg::kCarBaseHi, static_cast<uint32_t>(car_base >> 32) & 0xFF, "CAR_BASE_HI");
  env.note("CAR entry: %d ways at %010llx", car_ways, static_cast<unsigned long long>(car_base));
  if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return;
  const uint64_t live = maint_wait(env, "CAR entry");
  if (!live) return;
  const std::vector<uint64_t> window_written(in_window.begin(), in_window.end());
  dram_check_between(env, window_written, enter, live, "window line after CAR entry");
  env.model.unpin(enter);
  const LineData zero{};
  for (uint64_t a = car_base; a < car_base + car_bytes; a += kLineBytes) {
    env.model.set_line(a / kLineBytes, zero);
  }
  env.model.car_live(car_base, car_bytes, env.cycle);

  // Traffic on the same sets and the window; a range clean skips the locked ways
  std::vector<uint64_t> window_lines;
  for (uint64_t a = car_base; a < car_base + car_bytes; a += kLineBytes) {
    window_lines.push_back(a / kLineBytes);
  }
  LineFeeder radios(env, window_lines, 0x0E, 2);
  range_under_traffic(env, pool, pool[0], pool[n - 1], kOpClean, in_window,
                      "range clean with CAR live", &radios);
  audit_invariants(env, "with CAR live");
  check_occupancy(env, slices_log2, "with CAR live");

  // Keep exit while the radios stream into the window
  TrafficShape window;
  window.base = car_base;
  window.lines = static_cast<int>(car_bytes / kLineBytes);
  window.max_len = 15;
  push_random(env, 40, window, 0x0E);
  push_lines(env, pool, 40, mix, 0x11);
  env.run(300 + env.rng() % 300);
  env.note("CAR exit in keep mode under traffic");
  must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT");
  env.model.car_end(env.cycle);
  if (env.apb_read(reg::kStatus) & reg::kStatusCarLive) env.fault("CAR still live after a keep exit");
  push_lines(env, pool, 40, mix);
  if (!env.drain()) return;

  // The window lines are ordinary dirty lines now
  std::vector<uint64_t> with_window = pool;
  for (uint64_t a = car_base; a < car_base + car_bytes; a += kLineBytes) {
    if (!in_window.count(a / kLineBytes)) with_window.push_back(a / kLineBytes);
  }
  std::sort(with_window.begin(), with_window.end());
  range_under_traffic(env, with_window, car_base / kLineBytes,
                      (car_base + car_bytes) / kLineBytes - 1, kOpCleanInval, {},
                      "range clean-and-invalidate of the old window");
  expect_retention(env, "maintenance mix");
  env.readback();
  clean_invalidate_all(env);
}

// Many requests to one line, to one bank and to lines in transit, again and again
void test_stress_replay_storm(Env& env) {
  static const int kSlicesLog2[] = {2, 0, 1};
  const int slices_log2 = kSlicesLog2[(env.seed - 1) % 3];
  const bool retain = env.seed == 3;
  if (!stress_bring_up(env, slices_log2, false, retain, retain)) return;
  const int slice = static_cast<int>(env.rng() % (1u << slices_log2));
  port_pressure(env, 0, 20, 20);
  env.ddr.knobs.interleave = true;
  std::vector<TxnPtr> txns;
  auto expect_okay = [&](TxnPtr t) {
    t->expect_resp = kRespOkay;
    txns.push_back(t);
  };
  const int bank = static_cast<int>(env.seed % 8);
  const int transit_way = static_cast<int>(env.rng() % kScWays);
  LineMix heavy;
  heavy.full_write = 10;
  heavy.partial_write = 30;
  heavy.narrow_write = 15;
  env.hang_limit = 10000;
  for (int round = 0; round < 5 && !env.hung; round++) {
    // Absent lines one after another, each from every port with four IDs at once
    set_latency(env, 280, 320);
    const auto singles = slice_set_lines(slices_log2, slice, 77, 12, 1 + 12 * round);
    env.note("round %d: bursts on %zu absent lines of set 77", round, singles.size());
    for (uint64_t line : singles) {
      for (int i = 0; i < 8; i++) {
        for (int p = 0; p < kNumPorts; p++) {
          expect_okay(line_txn(env, p, line, 0, heavy, static_cast<int>(env.rng() % 4)));
        }
      }
      env.run(60 + env.rng() % 200);
    }
    if (!env.drain()) return;

    // Six sets of one bank, overflowing, with partial writes on hits
    set_latency(env, 60, 120);
    std::vector<uint64_t> lines;
    for (int k = 0; k < 6; k++) {
      for (uint64_t l : slice_set_lines(slices_log2, slice, bank + 8 * (k + 2), 20, 1 + round)) {
        lines.push_back(l);
      }
    }
    env.note("round %d: %zu lines of bank %d", round, lines.size(), bank);
    for (int i = 0; i < 80; i++) {
      for (int p = 0; p < kNumPorts; p++) {
        expect_okay(line_txn(env, p, lines[env.rng() % lines.size()], 0, heavy,
                             static_cast<int>(env.rng() % 8)));
      }
    }
    if (!env.drain()) return;

    // Three lines sharing one way: each miss evicts a dirty line the next request wants
    set_latency(env, 60, 300);
    set_mask(env, 5, 1u << transit_way);
    const auto transit = slice_set_lines(slices_log2, slice, 200 + round, 3, 0x40);
    env.note("round %d: three lines through one way", round);
    LineMix writes;
    writes.full_write = 30;
    writes.partial_write = 40;
    for (int i = 0; i < 60; i++) {
      for (int p = 0; p < kNumPorts; p++) {
        expect_okay(line_txn(env, p, transit[env.rng() % 3], 5, writes,
                             static_cast<int>(env.rng() % 2)));
      }
    }
    if (!env.drain()) return;

    // Hits on one bank while every port holds back R and B, so the return and write-ack
    // queues stay full
    env.note("round %d: hits on bank %d with R and B stalled", round, bank);
    port_pressure(env, 0, 85, 20);
    for (int i = 0; i < 40; i++) {
      for (int p = 0; p < kNumPorts; p++) {
        expect_okay(line_txn(env, p, lines[env.rng() % 16], 0, heavy,
                             static_cast<int>(env.rng() % 16)));
      }
    }
    if (!env.drain()) return;
    port_pressure(env, 0, 20, 20);
  }

  // Worst time from request to response
  uint64_t worst = 0;
  for (const TxnPtr& t : txns) {
    if (t->done) worst = std::max(worst, t->t_done - t->t_issue);
  }
  env.note("%zu requests, the slowest took %llu cycles", txns.size(),
           static_cast<unsigned long long>(worst));
  report_traffic(env);
  env.readback();
  check_occupancy(env, slices_log2, "after the storm");
  clean_invalidate_all(env);
}

// A mask shrinks to one way with 32 misses of its partition pending in one slice
void test_stress_mask_shrink(Env& env) {
  static const int kSlicesLog2[] = {0, 2, 1};
  const int slices_log2 = kSlicesLog2[(env.seed - 1) % 3];
  const bool parallel = env.seed == 2;
  const bool plru = env.seed == 3;
  if (!stress_bring_up(env, slices_log2, plru, true, parallel)) return;
  if (!backdoor_present()) {
    env.fault("the test reads the slices through the backdoor, which this build lacks");
    return;
  }
  end_check_options().masks_stable = false;
  const int slice = static_cast<int>(env.rng() % (1u << slices_log2));
  const uint8_t part = 3;
  const int latency = 300;

  // Background hits of partition 0 in another set of the slice
  const auto background = slice_set_lines(slices_log2, slice, 450, 12, 1);
  warm(env, 0, background);

  // Shrink when `issued` of the misses have reached memory, `delay` cycles later
  struct Moment {
    int issued;
    int delay;
  };
  static const Moment kMoments[] = {{32, 0}, {32, latency - 20}, {32, latency + 30}, {12, 0}};
  for (int k = 0; k < 8 && !env.hung; k++) {
    const Moment& moment = kMoments[(k + env.seed) % 4];
    const int set = 300 + 9 * k;
    const int way = static_cast<int>(env.rng() % kScWays);
    port_pressure(env, 5, 0, 0);
    set_latency(env, 60, 60);
    set_mask(env, part, 0xFFFF);

    // A full source set first
    const auto lines = slice_set_lines(slices_log2, slice, set, 64, 1);
    for (int i = 0; i < 20; i++) {
      env.read(i % kNumPorts, lines[i] * kLineBytes, 3, 4, kBurstIncr, -1, part);
    }
    if (!env.drain()) return;
    env.run(150);

    // 32 misses, reads and partial writes from every port, behind background hits
    port_pressure(env, 5, 30, 10);
    set_latency(env, latency, latency);
    LineMix mix;
    mix.full_write = 0;
    mix.partial_write = 30;
    mix.narrow_write = 10;
    for (int i = 20; i < 52; i++) {
      line_txn(env, i % kNumPorts, lines[i], part, mix);
      line_txn(env, (i + 1) % kNumPorts, background[env.rng() % background.size()], 0, mix);
    }
    const uint64_t begin = env.cycle;
    auto issued = [&] {
      int count = 0;
      for (int i = 20; i < 52; i++) count += env.ddr.line_reads.count(lines[i]) ? 1 : 0;
      return count;
    };
    while (issued() < moment.issued && env.cycle - begin < 4000 && !env.hung) env.step();
    const int pending = issued();
    env.run(static_cast<uint64_t>(moment.delay));
    env.note("set %d: mask of partition %d shrinks to way %d with %d misses at memory, %d cycles "
             "later", set, part, way, pending, moment.delay);
    if (pending < moment.issued) env.fault("the misses never reached memory together");
    set_mask(env, part, 1u << way);
    if (!env.drain()) return;

    // Lines outside the new mask stay and hit until replaced
    std::vector<HeldLine> kept;
    for (const HeldLine& h : held_lines(slices_log2)) {
      if (h.slice == slice && h.set == set && h.way != way && !h.retained) kept.push_back(h);
    }

    // Later misses of the partition go only to the one way, home or retained
    const uint64_t writes_before = env.ddr.writes;
    for (int i = 52; i < 64; i++) line_txn(env, i % kNumPorts, lines[i], part, mix);
    if (!env.drain()) return;
    const std::set<uint64_t> later(lines.begin() + 52, lines.end());
    int placed = 0;
    const auto now = held_lines(slices_log2);
    for (const HeldLine& h : now) {
      if (!later.count(h.line)) continue;
      placed++;
      if (h.way == way) continue;
      char buf[160];
      snprintf(buf, sizeof(buf), "line %09llx of partition %d installed in way %d of set %d%s, "
               "outside its one-way mask %04x", static_cast<unsigned long long>(h.line), part,
               h.way, h.set, h.retained ? " (retained)" : "", 1u << way);
      env.fault(buf);
    }
    std::set<std::tuple<int, int, uint64_t>> present;
    for (const HeldLine& h : now) present.insert({h.set, h.way, h.line});
    const uint64_t reads_before = env.ddr.reads;
    int lost = 0;
    for (const HeldLine& h : kept) {
      if (!present.count({h.set, h.way, h.line})) lost++;
      env.read(0, h.line * kLineBytes, 3, 4, kBurstIncr, -1, part);
    }
    if (!env.drain()) return;
    env.note("%zu lines kept outside the mask, %d later lines held, %llu memory writes meanwhile",
             kept.size(), placed, static_cast<unsigned long long>(env.ddr.writes - writes_before));
    if (lost) {
      char buf[128];
      snprintf(buf, sizeof(buf), "%d lines outside the shrunk mask were dropped without a "
               "replacement", lost);
      env.fault(buf);
    }
    if (env.ddr.reads != reads_before) {
      char buf[128];
      snprintf(buf, sizeof(buf), "reads of lines kept outside the mask caused %llu memory reads",
               static_cast<unsigned long long>(env.ddr.reads - reads_before));
      env.fault(buf);
    }

    // Every line of the set again, retained copies included, through the one-way mask
    for (int i = 0; i < 64; i++) {
      env.read(i % kNumPorts, lines[i] * kLineBytes, 3, 4, kBurstIncr, -1, part);
    }
    if (!env.drain()) return;
    check_occupancy(env, slices_log2, "after the shrink");
  }
  set_mask(env, part, 0xFFFF);
  report_traffic(env);
  expect_retention(env, "mask shrink");
  env.readback();
  audit_invariants(env, "after the mask shrinks");
  clean_invalidate_all(env);
}

TestRegistrar reg_stress_same_set("stress_same_set", test_stress_same_set);
TestRegistrar reg_stress_retention_churn("stress_retention_churn", test_stress_retention_churn);
TestRegistrar reg_stress_maint_mix("stress_maint_mix", test_stress_maint_mix);
TestRegistrar reg_stress_replay_storm("stress_replay_storm", test_stress_replay_storm);
TestRegistrar reg_stress_mask_shrink("stress_mask_shrink", test_stress_mask_shrink);

}  // namespace
