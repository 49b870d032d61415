// CAR, maintenance, stash, error and counter tests

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <numeric>
#include <set>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kSets = 512;
constexpr int kWays = 16;
constexpr int kExitKeep = 0;
constexpr int kExitFlush = 1;
constexpr int kExitDiscard = 2;
constexpr uint64_t kForever = ~0ULL;

const char* const kOpNames[] = {"none", "clean", "invalidate", "clean-and-invalidate"};
const char* const kScopeNames[] = {"range", "partition", "set/way", "all"};
const char* const kExitNames[] = {"keep", "flush", "discard"};

// Registers

uint32_t ctrl_of(int slices_log2, bool ret) {
  return reg::kCtrlEnable | (static_cast<uint32_t>(slices_log2) << reg::kCtrlSlicesShift) |
         (ret ? reg::kCtrlRetEn : 0);
}

// Counters

// Compares every counter with the expected values; returns false on a mismatch
bool check_counters(Env& env, const Counters& want, const char* when, bool events = true) {
  const Counters got = read_counters(env);
  bool ok = true;
  char buf[200];
  for (int p = 0; p < kParts; p++) {
    const int64_t pairs[3][2] = {{got.occupancy[p], want.occupancy[p]},
                                 {got.misses[p], want.misses[p]},
                                 {got.hits[p], want.hits[p]}};
    static const char* const kNames[] = {"CNT_OCCUPANCY", "CNT_MISSES", "CNT_HITS"};
    for (int k = 0; k < 3; k++) {
      if (k > 0 && !events) continue;
      if (pairs[k][0] == pairs[k][1]) continue;
      snprintf(buf, sizeof(buf), "%s: %s%d reads %lld, expected %lld", when, kNames[k], p,
               static_cast<long long>(pairs[k][0]), static_cast<long long>(pairs[k][1]));
      env.fault(buf);
      ok = false;
    }
  }
  return ok;
}

// Maintenance

struct MaintCmd {
  int op = kOpCleanInval;
  int scope = kScopeAll;
  uint64_t first = 0;
  uint64_t last = 0;
  int part = 0;
  int set = 0;
  int way = 0;
  int slice = 0;
};

// Writes the command's registers and starts it; returns the cycle before the start
uint64_t maint_start(Env& env, const MaintCmd& cmd) {
  if (cmd.scope == kScopeRange) {
    write_addr(env, reg::kMaintStartLo, cmd.first, "MAINT_START");
    write_addr(env, reg::kMaintEndLo, cmd.last, "MAINT_END");
  }
  const uint32_t sel = static_cast<uint32_t>(cmd.part) | (static_cast<uint32_t>(cmd.set) << 4) |
                       (static_cast<uint32_t>(cmd.way) << 16) |
                       (static_cast<uint32_t>(cmd.slice) << 20);
  must_write(env, reg::kMaintSel, sel, "MAINT_SEL");
  const uint64_t start = env.cycle;
  env.model.pin(start);
  const uint32_t value = static_cast<uint32_t>(cmd.op) | (static_cast<uint32_t>(cmd.scope) << 4) |
                         reg::kMaintStart;
  // A refused start would only time out later: stop the test here
  if (!env.apb_write(reg::kMaintCmd, value)) {
    char buf[128];
    snprintf(buf, sizeof(buf), "legal MAINT_CMD start %08x refused", value);
    env.fault(buf);
    env.hung = true;
  }
  return start;
}

std::vector<uint64_t> touched(Env& env) {
  const auto& lines = env.model.touched_lines();
  return std::vector<uint64_t>(lines.begin(), lines.end());
}

// Clean and invalidate everything, then DRAM must hold every byte and no line may stay
void final_flush(Env& env, const std::set<uint64_t>& skip = {}) {
  if (!env.drain()) return;
  env.note("final clean-and-invalidate of the whole cache");
  MaintCmd cmd;
  const uint64_t start = maint_start(env, cmd);
  const uint64_t done = maint_wait(env, "final clean-and-invalidate");
  env.model.unpin(start);
  if (!done || !env.drain()) return;
  Counters zero;
  check_counters(env, zero, "after the final clean-and-invalidate", false);
  expect_reg(env, reg::kStatus, reg::kStatusEmpty, reg::kStatusEmpty, "STATUS.EMPTY at the end");
  const int bad = dram_check_between(env, touched(env), env.cycle, env.cycle,
                                     "after the final clean-and-invalidate", skip);
  env.note("DRAM checked after the final clean-and-invalidate: %zu lines, %d bad bytes",
           env.model.touched_lines().size(), bad);
}

// Address helpers

// Lines each in its own (slice, set), from a random area
std::vector<uint64_t> spread_lines(Env& env, int slices_log2, int count, uint64_t base_tag) {
  std::set<int> used;
  std::vector<uint64_t> lines;
  while (static_cast<int>(lines.size()) < count) {
    const uint64_t line = ((base_tag + env.rng() % 4096) << 9) | (env.rng() % kSets);
    const int key = slice_of(line, slices_log2) * kSets + static_cast<int>(line % kSets);
    if (used.count(key)) continue;
    used.insert(key);
    lines.push_back(line);
  }
  return lines;
}

// One access inside one line: a read, a full or partial write; never a zero-strobe line
TxnPtr line_access(Env& env, int p, uint64_t line, uint8_t user, int write_pct = 50) {
  const uint64_t base = line * kLineBytes;
  const bool is_write = static_cast<int>(env.rng() % 100) < write_pct;
  const int size = static_cast<int>(env.rng() % 5);
  const uint64_t bytes = 1ULL << size;
  const uint64_t offset = (env.rng() % kLineBytes) & ~(bytes - 1);
  const int room = static_cast<int>((kLineBytes - offset) / bytes);
  const int len = static_cast<int>(env.rng() % room);
  if (!is_write) return env.read(p, base + offset, len, size, kBurstIncr, -1, user & 7);
  if (env.rng() % 3 == 0) return env.write(p, base, 3, 4, kBurstIncr, -1, user, true);
  TxnPtr t = env.write(p, base + offset, len, size, kBurstIncr, -1, user, env.rng() % 2 == 0);
  bool any = false;
  for (uint16_t s : t->wstrb) any = any || s != 0;
  if (!any) t->wstrb[0] = static_cast<uint16_t>(1u << ((base + offset) & 15));
  return t;
}

// A write whose strobes cover every byte of its one line
bool full_line_write(const AxiTxn& t) {
  if (!t.write) return false;
  const auto beats = burst_beats(t.addr, t.len, t.size, t.burst);
  uint64_t covered = 0;
  for (size_t n = 0; n < beats.size(); n++) {
    const uint64_t bus_base = beats[n].addr & ~static_cast<uint64_t>(kSubBytes - 1);
    for (int lane = beats[n].lower; lane <= beats[n].upper; lane++) {
      if ((t.wstrb[n] >> lane) & 1) covered |= 1ULL << ((bus_base + lane) & 63);
    }
  }
  return covered == ~0ULL;
}

// Random traffic over a pool, each line always with the same partition
void pool_traffic(Env& env, const std::vector<uint64_t>& pool, int count, int write_pct,
                  const std::map<uint64_t, int>& part_of, int ports = kAllPorts) {
  for (int i = 0; i < count; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      if (!((ports >> p) & 1)) continue;
      const uint64_t line = pool[env.rng() % pool.size()];
      auto it = part_of.find(line);
      line_access(env, p, line, static_cast<uint8_t>(it == part_of.end() ? 0 : it->second),
                  write_pct);
    }
  }
}

bool ports_idle(Env& env) {
  for (auto& bfm : env.port) {
    if (!bfm->idle()) return false;
  }
  return true;
}

// CAR window

struct CarWindow {
  uint64_t base = 0;
  uint64_t size = 0;
  int ways = 1;
  int part = 0;
  std::vector<uint64_t> lines() const {
    std::vector<uint64_t> out;
    for (uint64_t a = base; a < base + size; a += kLineBytes) out.push_back(a / kLineBytes);
    return out;
  }
};

CarWindow car_window(int slices_log2, int ways, int part, uint64_t area) {
  CarWindow w;
  w.ways = ways;
  w.part = part;
  w.size = static_cast<uint64_t>(ways) * (1ULL << slices_log2) * kWay;
  uint64_t align = 1;
  while (align < w.size) align <<= 1;
  w.base = (area + align - 1) / align * align;
  return w;
}

// Enters CAR and waits for the window to go live; the model takes the zeroed window.
// With memory ready, the dirty copies of the listed window lines must be in DRAM by then.
bool car_enter(Env& env, const CarWindow& w, int exit_mode,
               const std::vector<uint64_t>& written = {}) {
  const uint64_t start = env.cycle;
  env.model.pin(start);
  must_write(env, reg::kCarCtrl,
            static_cast<uint32_t>(w.ways) | (static_cast<uint32_t>(exit_mode) << 8) |
                (static_cast<uint32_t>(w.part) << 12),
            "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, w.base, "CAR_BASE");
  env.note("CAR entry: %d ways, window %010llx of %llu KiB, partition %d", w.ways,
           static_cast<unsigned long long>(w.base),
           static_cast<unsigned long long>(w.size / 1024), w.part);
  if (!env.apb_write(reg::kCarCmd, reg::kCarEnter)) {
    env.fault("legal CAR_CMD.ENTER refused");
    return false;
  }
  const uint64_t done = maint_wait(env, "CAR entry");
  env.model.unpin(start);
  if (!done) return false;
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, reg::kStatusCarLive,
             "STATUS after CAR entry");
  if (!written.empty()) dram_check_between(env, written, start, done, "window line after CAR entry");
  const LineData zero{};
  for (uint64_t line : w.lines()) env.model.set_line(line, zero);
  env.model.car_live(w.base, w.size, env.cycle);
  return true;
}

// Traffic

TrafficShape window_shape(uint64_t base, uint64_t size) {
  TrafficShape shape;
  shape.base = base;
  shape.lines = static_cast<int>(std::min<uint64_t>(size / kLineBytes, 4096));
  shape.max_len = 15;
  return shape;
}

// Counter model of a cache where no set ever overflows

struct CacheModel {
  std::map<uint64_t, int> part_of;
  Counters want;

  void access(uint64_t line, int part, bool allocating) {
    if (part_of.count(line)) {
      want.hits[part]++;
      return;
    }
    if (!allocating) return;
    want.misses[part]++;
    want.occupancy[part]++;
    part_of[line] = part;
  }
  void drop(uint64_t line) {
    auto it = part_of.find(line);
    if (it == part_of.end()) return;
    want.occupancy[it->second]--;
    part_of.erase(it);
  }
  void clear_events() {
    want.hits.fill(0);
    want.misses.fill(0);
  }
};

// Tests

// Counters against a model of the cache, waves of one access per line, masks changing
void test_counters(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  if (env.seed % 2 == 0) stress_knobs(env);
  const int slices = 1 << slices_log2;
  auto pool = spread_lines(env, slices_log2, 300 * slices, 0x100);
  CacheModel cache;
  check_counters(env, cache.want, "after reset");

  for (int wave = 0; wave < 24 && !env.hung; wave++) {
    std::vector<uint64_t> picked = pool;
    std::shuffle(picked.begin(), picked.end(), env.rng);
    picked.resize(40 + env.rng() % 60);
    for (uint64_t line : picked) {
      const int part = static_cast<int>(env.rng() % kParts);
      const uint8_t hint = env.rng() % 4 == 0 ? 8 : 0;
      line_access(env, static_cast<int>(env.rng() % kNumPorts), line,
                  static_cast<uint8_t>(part | hint));
      cache.access(line, part, true);
    }

    // Rewrite masks while the wave runs: with one line per set every mask has a free way
    while (!ports_idle(env) && !env.hung) {
      env.run(5 + env.rng() % 40);
      const uint32_t mask = static_cast<uint32_t>(env.rng() & 0xFFFF);
      must_write(env, reg::kPartMask0 + 4 * (env.rng() % kParts), mask ? mask : 0x8000,
                "PART_MASKn");
    }
    if (!env.drain()) return;
    char when[64];
    snprintf(when, sizeof(when), "after wave %d", wave);
    check_counters(env, cache.want, when);

    // Clear the event counters now and then; occupancy stays
    if (wave % 7 == 3) {
      must_write(env, reg::kCntClear, 1, "CNT_CLEAR");
      cache.clear_events();
      check_counters(env, cache.want, "after CNT_CLEAR");
    }

    // Drop one partition's lines or a range now and then
    if (wave % 5 == 4) {
      MaintCmd cmd;
      cmd.op = env.rng() % 2 ? kOpInval : kOpCleanInval;
      cmd.scope = kScopePart;
      cmd.part = static_cast<int>(env.rng() % kParts);
      env.note("%s of partition %d", kOpNames[cmd.op], cmd.part);
      const uint64_t start = maint_start(env, cmd);
      if (!maint_wait(env, "partition maintenance")) return;
      env.model.unpin(start);
      env.drain();
      std::vector<uint64_t> dropped;
      for (const auto& [line, part] : cache.part_of) {
        if (part == cmd.part) dropped.push_back(line);
      }
      for (uint64_t line : dropped) {
        cache.drop(line);
        if (cmd.op == kOpInval) env.model.set_line(line, env.ddr.read_line(line));
      }
      check_counters(env, cache.want, "after partition maintenance");
    }
  }
  for (int p = 0; p < kParts; p++) must_write(env, reg::kPartMask0 + 4 * p, 0xFFFF, "PART_MASKn");
  env.readback();
  final_flush(env);
}

// Zero-strobe lines: OKAY, no DRAM write, no allocation, cache enabled and disabled
void test_zero_strobe(Env& env) {
  if (!bring_up(env, true, 2)) return;
  auto lines = spread_lines(env, 2, 48, 0x300);
  std::vector<uint64_t> cached(lines.begin(), lines.begin() + 16);
  warm(env, 0, cached);
  for (int i = 16; i < 24; i++) env.write(1, lines[i] * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  env.drain();
  const Counters before = read_counters(env);
  const uint64_t reads = env.ddr.reads;
  const uint64_t writes = env.ddr.writes;

  // Zero strobes on absent, clean and dirty lines, whole bursts and one line of a burst
  for (int round = 0; round < 2; round++) {
    for (size_t i = 0; i < lines.size(); i++) {
      const int p = static_cast<int>(env.rng() % kNumPorts);
      const uint64_t addr = lines[i] * kLineBytes;
      TxnPtr t = env.write(p, addr, static_cast<int>(env.rng() % 4), 4, kBurstIncr, -1,
                           static_cast<uint8_t>(env.rng() % 16));
      for (auto& s : t->wstrb) s = 0;
      t->expect_resp = kRespOkay;
    }
  }
  if (!env.drain()) return;
  if (env.ddr.reads != reads || env.ddr.writes != writes) {
    env.fault("zero-strobe writes caused memory traffic");
  }
  Counters want = before;
  const Counters after = read_counters(env);
  want.hits = after.hits;
  want.misses = after.misses;
  check_counters(env, want, "after zero-strobe writes");
  env.readback();

  // A two-line burst whose second line has no strobes: only the first line is touched
  const uint64_t pair = 0x7654000;
  TxnPtr t = env.write(2, pair + 32, 3, 4, kBurstIncr, -1, 0);
  t->wstrb[2] = t->wstrb[3] = 0;
  env.drain();
  if (env.ddr.line_reads.count(pair / kLineBytes + 1)) {
    env.fault("zero-strobe line of a burst was fetched");
  }

  // Cache disabled: nothing reaches DRAM
  env.configure(false, 2);
  const uint64_t writes_off = env.ddr.writes;
  for (int i = 0; i < 16; i++) {
    TxnPtr z = env.write(static_cast<int>(env.rng() % kNumPorts),
                         lines[env.rng() % lines.size()] * kLineBytes + 16 * (env.rng() % 4), 0, 4,
                         kBurstIncr);
    z->wstrb[0] = 0;
    z->expect_resp = kRespOkay;
  }
  env.drain();
  if (env.ddr.writes != writes_off) env.fault("zero-strobe writes reached DRAM, cache disabled");
  env.configure(true, 2);
  final_flush(env);
}

// Per-port order: hits on other IDs pass a read miss, and write hits pass a slow write
void test_resp_order(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = 250;
  env.ddr.knobs.lat_max = 350;
  std::vector<uint64_t> hot;
  for (int i = 0; i < 24; i++) hot.push_back(0x5000 + 7 * i);
  warm(env, 0, hot);
  uint64_t worst_read = 0;
  uint64_t worst_write = 0;
  int checked = 0;
  for (int round = 0; round < 40 && !env.hung; round++) {
    const int p = round % kNumPorts;
    const int miss_id = static_cast<int>(env.rng() % 64);
    const uint64_t miss_line = 0x200000 + static_cast<uint64_t>(round) * 0x2041;
    const bool writes = round % 2 == 1;
    TxnPtr miss;
    if (writes) {
      miss = env.write(p, miss_line * kLineBytes + 8, 0, 3, kBurstIncr, miss_id, 0, true);
    } else {
      miss = env.read(p, miss_line * kLineBytes, 3, 4, kBurstIncr, miss_id);
    }
    env.run(4);
    std::vector<TxnPtr> hits;
    for (int k = 0; k < 8; k++) {
      int id = static_cast<int>(env.rng() % 64);
      if (id == miss_id) id = (id + 1) % 64;
      // A few hits share one ID, so their order is checked as well
      if (k > 0 && env.rng() % 3 == 0) id = hits.back()->id;
      const uint64_t line = hot[env.rng() % hot.size()];
      if (writes) {
        hits.push_back(env.write(p, line * kLineBytes, 0, 4, kBurstIncr, id, 0, false));
      } else {
        hits.push_back(env.read(p, line * kLineBytes, 3, 4, kBurstIncr, id));
      }
      env.run(12);
    }
    // A same-ID access behind the miss must wait for it
    TxnPtr behind = writes ? env.write(p, hot[0] * kLineBytes, 0, 4, kBurstIncr, miss_id, 0, false)
                           : env.read(p, hot[0] * kLineBytes, 3, 4, kBurstIncr, miss_id);
    if (!env.drain()) return;
    for (const TxnPtr& h : hits) {
      const uint64_t from = writes ? std::max(h->t_accept, h->t_wlast) : h->t_accept;
      const uint64_t to = writes ? h->t_done : h->t_first;
      const uint64_t latency = to - from;
      uint64_t& worst = writes ? worst_write : worst_read;
      worst = std::max(worst, latency);
      checked++;
      if (latency > 16) {
        char buf[200];
        snprintf(buf, sizeof(buf),
                 "port %d %s hit id %d behind a miss on id %d: %llu cycles to its first response",
                 p, writes ? "write" : "read", h->id, miss_id,
                 static_cast<unsigned long long>(latency));
        env.fault(buf);
      }
    }
    if (behind->t_done < miss->t_done) env.fault("same-ID response overtook the miss");
  }
  printf("MEASURE hits behind a miss on another ID: worst read %llu cycles, worst write B %llu "
         "cycles, %d hits\n",
         static_cast<unsigned long long>(worst_read), static_cast<unsigned long long>(worst_write),
         checked);
  env.readback();
  final_flush(env);
}

// Maintenance under traffic, one scope and operation per step, done guarantee at MAINT_DONE
void test_maint_scopes(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  if (env.seed > 3) stress_knobs(env);
  env.ddr.knobs.lat_max = std::min(env.ddr.knobs.lat_max, 200);

  // Pool of lines over a few areas, each line with a fixed partition
  std::vector<uint64_t> pool;
  std::map<uint64_t, int> part_of;
  for (int i = 0; i < 600; i++) {
    const uint64_t line = (0x40000 + static_cast<uint64_t>(i) * 37) ^ ((env.rng() % 8) << 12);
    if (part_of.count(line)) continue;
    pool.push_back(line);
    part_of[line] = static_cast<int>(env.rng() % 4);
  }
  std::sort(pool.begin(), pool.end());

  for (int step = 0; step < 12 && !env.hung; step++) {
    pool_traffic(env, pool, 60, 60, part_of);
    env.run(300);
    MaintCmd cmd;
    cmd.op = 1 + static_cast<int>(env.rng() % 3);
    cmd.scope = step % 4 == 2 ? kScopeRange : static_cast<int>(env.rng() % 4);
    if (cmd.scope == kScopeSetWay) cmd.scope = kScopeRange;
    std::vector<uint64_t> scope;
    if (cmd.scope == kScopeRange) {
      const size_t a = env.rng() % pool.size();
      const size_t b = std::min(pool.size() - 1, a + env.rng() % 200);
      cmd.first = pool[a] * kLineBytes + env.rng() % kLineBytes;
      cmd.last = pool[b] * kLineBytes + env.rng() % kLineBytes;
      for (uint64_t line : pool) {
        if (line >= pool[a] && line <= pool[b]) scope.push_back(line);
      }
    } else if (cmd.scope == kScopePart) {
      cmd.part = static_cast<int>(env.rng() % 4);
      for (uint64_t line : pool) {
        if (part_of[line] == cmd.part) scope.push_back(line);
      }
    } else {
      scope = pool;
    }
    std::set<uint64_t> in_scope(scope.begin(), scope.end());

    // An invalidate may drop data, so traffic keeps out of its scope except for reads
    if (!env.drain()) return;
    std::vector<uint64_t> outside;
    for (uint64_t line : pool) {
      if (!in_scope.count(line)) outside.push_back(line);
    }
    env.note("step %d: %s by %s over %zu lines under traffic", step, kOpNames[cmd.op],
             kScopeNames[cmd.scope], scope.size());
    std::map<uint64_t, LineData> before;
    if (cmd.op == kOpInval) {
      for (uint64_t line : scope) before[line] = env.ddr.read_line(line);
      if (!outside.empty()) pool_traffic(env, outside, 80, 60, part_of);
      pool_traffic(env, scope, 20, 0, part_of);
    } else {
      pool_traffic(env, pool, 100, 60, part_of);
    }
    env.run(20 + env.rng() % 200);
    if (cmd.op == kOpInval) {
      for (uint64_t line : scope) env.model.allow_alternative(line, env.cycle, kForever, before[line]);
    }
    const uint64_t start = maint_start(env, cmd);
    const uint64_t done = maint_wait(env, "maintenance under traffic");
    if (!done) return;
    if (cmd.op & kOpClean) {
      dram_check_between(env, scope, start, done, "at MAINT_DONE of a clean");
    }
    env.model.unpin(start);
    if (!env.drain()) return;
    if (cmd.op == kOpInval) {
      for (uint64_t line : scope) env.model.set_line(line, env.ddr.read_line(line));
    }
    // Read the scope back: dropped lines return DRAM's data
    for (uint64_t line : scope) {
      env.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part_of[line]));
    }
    env.drain();
  }
  final_flush(env);
}

// Set/way and range commands on known ways, serial accesses
void test_maint_directed(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  const int slices = 1 << slices_log2;
  const int slice = static_cast<int>(env.rng() % slices);
  const int set = 100 + static_cast<int>(env.rng() % (kSets - 100));

  env.note("%d slices: set %d of slice %d filled way by way", slices, set, slice);

  // Fill one set serially: line i lands in way i, odd ways dirty
  std::vector<uint64_t> lines;
  for (int w = 0; w < kWays; w++) {
    lines.push_back(line_in(slices_log2, slice, set, lines.empty() ? 0x21 : (lines.back() >> 9) + 1));
    TxnPtr t = (w % 2) ? env.write(0, lines.back() * kLineBytes, 3, 4, kBurstIncr, 1, 0)
                       : env.read(0, lines.back() * kLineBytes, 3, 4, kBurstIncr, 1);
    if (!env.wait_done(t)) return;
  }
  env.drain();
  for (uint64_t line : lines) env.read(1, line * kLineBytes, 3, 4, kBurstIncr, 2);
  env.drain();

  auto reads_of = [&](uint64_t line) {
    auto it = env.ddr.line_reads.find(line);
    return it == env.ddr.line_reads.end() ? 0 : it->second;
  };
  auto check_kept = [&](int way, bool kept, const char* what) {
    const int before = reads_of(lines[way]);
    auto rd = env.read(2, lines[way] * kLineBytes, 3, 4, kBurstIncr, 3);
    env.wait_done(rd);
    env.drain();
    const bool fetched = reads_of(lines[way]) != before;
    if (fetched == kept) {
      char buf[160];
      snprintf(buf, sizeof(buf), "%s: way %d of set %d slice %d %s", what, way, set, slice,
               kept ? "missed although it must stay" : "hit although it must be dropped");
      env.fault(buf);
    }
  };

  // Clean one dirty way: DRAM gets the data, the line stays
  MaintCmd cmd;
  cmd.scope = kScopeSetWay;
  cmd.set = set;
  cmd.slice = slice;
  cmd.op = kOpClean;
  cmd.way = 3;
  uint64_t start = maint_start(env, cmd);
  uint64_t done = maint_wait(env, "set/way clean");
  if (!done) return;
  dram_check_between(env, {lines[3]}, start, done, "set/way clean");
  env.model.unpin(start);
  check_kept(3, true, "set/way clean");

  // Invalidate a dirty way: the line is dropped and DRAM's older data comes back
  cmd.op = kOpInval;
  cmd.way = 5;
  const LineData old5 = env.ddr.read_line(lines[5]);
  start = maint_start(env, cmd);
  done = maint_wait(env, "set/way invalidate");
  env.model.unpin(start);
  env.model.set_line(lines[5], old5);
  if (env.ddr.read_line(lines[5]) != old5) env.fault("set/way invalidate wrote the line back");
  check_kept(5, false, "set/way invalidate");

  // Clean-and-invalidate a dirty way, and one way of a clean line
  cmd.op = kOpCleanInval;
  cmd.way = 7;
  start = maint_start(env, cmd);
  done = maint_wait(env, "set/way clean-and-invalidate");
  dram_check_between(env, {lines[7]}, start, done, "set/way clean-and-invalidate");
  env.model.unpin(start);
  check_kept(7, false, "set/way clean-and-invalidate");
  check_kept(9, true, "way beside a set/way command");

  // A range smaller than the cache: only lines inside it move
  std::vector<uint64_t> area;
  for (int i = 0; i < 64; i++) area.push_back(0x90000 + static_cast<uint64_t>(i));
  for (uint64_t line : area) env.write(3, line * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  env.drain();
  std::vector<uint64_t> inside(area.begin() + 10, area.begin() + 30);
  std::vector<uint64_t> outside(area.begin(), area.begin() + 10);
  outside.insert(outside.end(), area.begin() + 30, area.end());
  cmd = MaintCmd();
  cmd.op = kOpClean;
  cmd.scope = kScopeRange;
  cmd.first = area[10] * kLineBytes + 17;
  cmd.last = area[29] * kLineBytes + 3;
  start = maint_start(env, cmd);
  done = maint_wait(env, "range clean");
  dram_check_between(env, inside, start, done, "range clean");
  env.model.unpin(start);
  for (uint64_t line : outside) {
    if (env.ddr.image().count(line)) {
      char buf[96];
      snprintf(buf, sizeof(buf), "range clean wrote line %09llx outside its range",
               static_cast<unsigned long long>(line));
      env.fault(buf);
      break;
    }
  }

  // Invalidate a range: inside lines refetched with DRAM data, outside lines hit
  cmd.op = kOpInval;
  cmd.first = area[40] * kLineBytes;
  cmd.last = area[47] * kLineBytes;
  start = maint_start(env, cmd);
  done = maint_wait(env, "range invalidate");
  env.model.unpin(start);
  const uint64_t reads = env.ddr.reads;
  for (int i = 40; i <= 47; i++) env.model.set_line(area[i], env.ddr.read_line(area[i]));
  for (int i = 36; i <= 51; i++) env.read(4, area[i] * kLineBytes, 3, 4, kBurstIncr);
  env.drain();
  if (env.ddr.reads - reads != 8) {
    char buf[128];
    snprintf(buf, sizeof(buf), "range invalidate of 8 lines: %llu memory reads for 16 lines read",
             static_cast<unsigned long long>(env.ddr.reads - reads));
    env.fault(buf);
  }
  final_flush(env);
}

// Boot from CAR with memory-ready low, then memory-ready, then exit under traffic
void test_car_boot(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  const int exit_mode = static_cast<int>((env.seed - 1) / 3 % 3);
  if (!bring_up(env, true, slices_log2, false)) return;
  const CarWindow w = car_window(slices_log2, 1 + static_cast<int>(env.seed % 2), 3,
                                 0x10000000ULL + (env.seed << 20));
  if (!car_enter(env, w, exit_mode)) return;
  Counters want;
  want.occupancy[w.part] = static_cast<int64_t>(w.lines().size());
  check_counters(env, want, "after CAR entry", false);

  // Inside the window works, outside is refused with no memory traffic
  TrafficShape inside = window_shape(w.base, w.size);
  inside.random_part = true;
  TrafficShape outside;
  outside.base = w.base + 2 * w.size;
  outside.lines = 512;
  outside.random_part = true;
  push_random(env, 60, inside);
  push_random(env, 20, outside);
  if (!env.drain()) return;
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");
  env.readback();

  // Memory becomes ready: both areas work
  env.set_mem_ready(true);
  env.run(10);
  push_random(env, 60, inside);
  push_random(env, 60, outside);
  if (!env.drain()) return;
  push_random(env, 100, outside);
  TrafficShape inside_reads = inside;
  inside_reads.write_pct = exit_mode == kExitDiscard ? 0 : 50;
  push_random(env, 40, inside_reads);
  env.run(200 + env.rng() % 300);

  // Exit under traffic
  std::map<uint64_t, LineData> dram;
  if (exit_mode == kExitDiscard) {
    for (uint64_t line : w.lines()) dram[line] = env.ddr.read_line(line);
  }
  env.note("CAR exit in %s mode under traffic", kExitNames[exit_mode]);
  if (exit_mode == kExitDiscard) {
    for (uint64_t line : w.lines()) env.model.allow_alternative(line, env.cycle, kForever, dram[line]);
  }
  const uint64_t start = env.cycle;
  env.model.pin(start);
  must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT");
  env.model.car_end(env.cycle);
  uint64_t done = env.cycle;
  if (exit_mode != kExitKeep) done = maint_wait(env, "CAR exit");
  if (!done) return;
  if (exit_mode == kExitFlush) dram_check_between(env, w.lines(), start, done, "CAR flush exit");
  env.model.unpin(start);
  if (!env.drain()) return;
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0,
             "STATUS after CAR exit");
  if (exit_mode == kExitDiscard) {
    for (uint64_t line : w.lines()) env.model.set_line(line, env.ddr.read_line(line));
  }
  push_random(env, 40, inside);
  push_random(env, 40, outside);
  env.drain();
  env.readback();
  final_flush(env);
}

// CAR entry with window lines cached dirty, clean, retained or with fills pending
void test_car_entry_cached(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  const bool retention = env.seed % 2 == 0;
  if (retention) must_write(env, reg::kCtrl, ctrl_of(slices_log2, true), "CTRL.RET_EN");
  const CarWindow w = car_window(slices_log2, 1 + static_cast<int>(env.seed % 3), 5, 0x20000000ULL);
  const auto window = w.lines();

  // Crowd a few sets of the window so lines move to other sets when retention is on
  std::vector<uint64_t> written;
  for (int i = 0; i < 24; i++) {
    const uint64_t line = window[env.rng() % window.size()];
    written.push_back(line);
    for (int k = 0; k < 20; k++) {
      env.read(static_cast<int>(env.rng() % kNumPorts),
               (line + static_cast<uint64_t>(k + 1) * (w.size / kLineBytes) * 4) * kLineBytes, 3, 4,
               kBurstIncr);
    }
    env.write(static_cast<int>(env.rng() % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  }
  for (int i = 0; i < 24; i++) env.read(0, window[env.rng() % window.size()] * kLineBytes, 3, 4, kBurstIncr);
  env.drain();

  // Partial writes to absent window lines, acknowledged while their fills are outstanding
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  for (int i = 0; i < 16; i++) {
    const uint64_t line = window[env.rng() % window.size()];
    written.push_back(line);
    env.write(static_cast<int>(env.rng() % kNumPorts), line * kLineBytes + 16, 0, 4, kBurstIncr,
              -1, 0, false);
  }
  while (!ports_idle(env) && !env.hung) env.step();
  env.note("window lines written; entering CAR with %s and fills pending",
           retention ? "retention on" : "retention off");
  if (!car_enter(env, w, kExitFlush, written)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;

  // Exactly one zeroed copy of each window line, and no memory traffic for it
  const uint64_t reads = env.ddr.reads;
  for (uint64_t line : written) env.read(1, line * kLineBytes, 3, 4, kBurstIncr);
  for (int i = 0; i < 64; i++) env.read(2, window[env.rng() % window.size()] * kLineBytes, 3, 4, kBurstIncr);
  env.drain();
  if (env.ddr.reads != reads) env.fault("a read of the live CAR window reached memory");
  const uint32_t car_lines = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * w.part);
  if (car_lines != window.size()) {
    char buf[128];
    snprintf(buf, sizeof(buf), "CNT_OCCUPANCY%d reads %u after CAR entry, expected %zu", w.part,
             car_lines, window.size());
    env.fault(buf);
  }

  // Flush exit: DRAM then holds the window's data
  const uint64_t start = env.cycle;
  env.model.pin(start);
  must_refuse(env, reg::kCarCtrl, 1, "CAR_CTRL while CAR is live");
  must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT");
  env.model.car_end(env.cycle);
  const uint64_t done = maint_wait(env, "CAR flush exit");
  if (!done) return;
  dram_check_between(env, window, start, done, "CAR flush exit");
  env.model.unpin(start);
  final_flush(env);
}

// CAR exit in keep mode while the three radio ports stream into the window
void test_car_exit_keep_stream(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  stress_knobs(env);
  env.ddr.knobs.lat_max = 200;
  const CarWindow w = car_window(slices_log2, 2, 6, 0x30000000ULL);
  if (!car_enter(env, w, kExitKeep)) return;

  // Radios stream whole lines and read them back; the other ports work outside
  const uint64_t radio_bytes = w.size / 4;
  auto stream = [&](int rounds) {
    for (int i = 0; i < rounds; i++) {
      for (int r = 0; r < 3; r++) {
        const uint64_t base = w.base + radio_bytes * static_cast<uint64_t>(r);
        const uint64_t addr = base + (env.rng() % (radio_bytes / 1024)) * 1024;
        const uint8_t user = static_cast<uint8_t>(1 + r) | 8;
        env.write(1 + r, addr, 63, 4, kBurstIncr, static_cast<int>(env.rng() % 4), user);
        env.read(1 + r, addr + 64 * (env.rng() % 16), 3, 4, kBurstIncr, -1, user & 7);
      }
    }
  };
  TrafficShape outside;
  outside.base = w.base + 4 * w.size;
  outside.lines = 1024;
  outside.random_part = true;
  stream(30);
  push_random(env, 80, outside, 0x11);
  env.run(500 + env.rng() % 500);
  env.note("CAR exit in keep mode while the radios stream");
  must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT");
  env.model.car_end(env.cycle);
  expect_reg(env, reg::kStatus, reg::kStatusCarLive, 0, "STATUS.CAR_LIVE after a keep exit");
  stream(30);
  push_random(env, 80, outside, 0x11);
  if (!env.drain()) return;

  // The window's lines are ordinary dirty lines now: a full set pushes them out
  TrafficShape conflict;
  conflict.base = w.base + 8 * w.size;
  conflict.lines = 4096;
  conflict.write_pct = 30;
  push_random(env, 200, conflict);
  env.drain();
  env.readback();
  final_flush(env);
}

// Stash windows

struct StashWindow {
  bool enabled = false;
  uint64_t base = 0;
  uint64_t buf_bytes = 0;
  int hdr_lines = 1;
  int num_bufs = 1;
  int part = 0;

  bool inside(uint64_t line) const {
    const uint64_t addr = line * kLineBytes;
    return enabled && addr >= base && addr < base + buf_bytes * num_bufs;
  }
  bool header(uint64_t line) const {
    return inside(line) && (line * kLineBytes - base) % buf_bytes < static_cast<uint64_t>(hdr_lines) * kLineBytes;
  }
};

StashWindow stash_config(Env& env, int r, uint64_t area) {
  StashWindow s;
  s.enabled = true;
  const int size_code = static_cast<int>(env.rng() % 4);
  s.buf_bytes = 2048ULL << size_code;
  s.hdr_lines = 1 + static_cast<int>(env.rng() % 8);
  s.num_bufs = 1 + static_cast<int>(env.rng() % 4);
  s.part = 1 + static_cast<int>(env.rng() % 7);
  s.base = area;
  must_write(env, reg::kStashCfg + reg::kStashStride * r, static_cast<uint32_t>(s.hdr_lines) << 4 | 1u << 16,
            "STASHr_CFG disable");
  write_addr(env, reg::kStashBaseLo + reg::kStashStride * r, s.base, "STASHr_BASE");
  const uint32_t cfg = static_cast<uint32_t>(size_code) | (static_cast<uint32_t>(s.hdr_lines) << 4) |
                       (static_cast<uint32_t>(s.num_bufs) << 16) |
                       (static_cast<uint32_t>(s.part) << 28) | (1u << 31);
  must_write(env, reg::kStashCfg + reg::kStashStride * r, cfg, "STASHr_CFG");
  env.note("radio %d window %010llx: %d buffers of %llu bytes, %d header lines, partition %d", r,
           static_cast<unsigned long long>(s.base), s.num_bufs,
           static_cast<unsigned long long>(s.buf_bytes), s.hdr_lines, s.part);
  return s;
}

// Hinted writes inside and outside the windows, one at a time, against the counter model
void test_stash_classify(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  CacheModel cache;
  char buf[200];
  for (int run = 0; run < 3 && !env.hung; run++) {
    std::array<StashWindow, 3> win;
    for (int r = 0; r < 3; r++) {
      win[r] = stash_config(env, r, 0x50000000ULL + static_cast<uint64_t>(run) * 0x1000000 +
                                        static_cast<uint64_t>(r) * 0x100000);
    }
    for (int step = 0; step < 150 && !env.hung; step++) {
      const int r = static_cast<int>(env.rng() % 3);
      const StashWindow& s = win[r];
      // Mostly this radio's window, sometimes a neighbour's or outside
      uint64_t line = s.base / kLineBytes + env.rng() % (s.buf_bytes * s.num_bufs / kLineBytes);
      const int where = static_cast<int>(env.rng() % 10);
      if (where == 0) line = win[(r + 1) % 3].base / kLineBytes + env.rng() % 64;
      if (where == 1) line = 0x60000000ULL / kLineBytes + env.rng() % 4096;
      int p = 1 + r;
      const int who = static_cast<int>(env.rng() % 10);
      if (who == 0) p = 0;
      if (who == 1) p = 4;
      const bool hint = env.rng() % 5 != 0;
      const bool is_read = env.rng() % 5 == 0;
      const uint8_t part = static_cast<uint8_t>(env.rng() % kParts);
      const bool header_line = p >= 1 && p <= 3 && hint && !is_read && win[p - 1].header(line);
      const bool payload = p >= 1 && p <= 3 && hint && !is_read && win[p - 1].inside(line) &&
                           !header_line;
      const bool was_cached = cache.part_of.count(line) != 0;

      const uint64_t reads = env.ddr.reads;
      const uint64_t writes = env.ddr.writes;
      TxnPtr t = is_read ? env.read(p, line * kLineBytes, 3, 4, kBurstIncr, -1, part)
                         : line_access(env, p, line, static_cast<uint8_t>(part | (hint ? 8 : 0)), 100);
      if (!env.wait_done(t)) return;
      env.drain();
      const bool full = full_line_write(*t);
      const int count_part = header_line ? win[p - 1].part : part;
      cache.access(line, count_part, !payload);
      snprintf(buf, sizeof(buf), "run %d step %d: %s %s by port %d%s to line %09llx", run, step,
               is_read ? "read" : (full ? "full write" : "partial write"),
               header_line ? "header" : (payload ? "payload" : "ordinary"), p, hint ? " hinted" : "",
               static_cast<unsigned long long>(line));
      if (!check_counters(env, cache.want, buf)) return;

      // Memory traffic each kind must cause
      const uint64_t new_reads = env.ddr.reads - reads;
      const uint64_t new_writes = env.ddr.writes - writes;
      const uint64_t want_reads = (was_cached || payload || full) ? 0 : 1;
      const uint64_t want_writes = (payload && !was_cached) ? 1 : 0;
      if (new_reads != want_reads || new_writes != want_writes) {
        char text[300];
        snprintf(text, sizeof(text), "%s: %llu memory reads and %llu writes, expected %llu and %llu",
                 buf, static_cast<unsigned long long>(new_reads),
                 static_cast<unsigned long long>(new_writes),
                 static_cast<unsigned long long>(want_reads),
                 static_cast<unsigned long long>(want_writes));
        env.fault(text);
      }
      if (payload && !was_cached) dram_check_between(env, {line}, env.cycle, env.cycle, buf);
    }

    // A partial header line merges with a fill already in flight
    env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 300;
    for (int r = 0; r < 3; r++) {
      uint64_t line = win[r].base / kLineBytes + static_cast<uint64_t>(win[r].buf_bytes / kLineBytes);
      if (win[r].num_bufs == 1) line = win[r].base / kLineBytes;
      line += env.rng() % win[r].hdr_lines;
      if (cache.part_of.count(line)) continue;
      const Counters before = read_counters(env);
      const int reads_before = env.ddr.line_reads.count(line) ? env.ddr.line_reads[line] : 0;
      env.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, 0);
      env.run(3 + env.rng() % 20);
      env.write(1 + r, line * kLineBytes + 16 * (env.rng() % 4), 0, 4, kBurstIncr, -1, 8, false);
      env.drain();
      env.read(2, line * kLineBytes, 3, 4, kBurstIncr, -1, 0);
      env.drain();
      if (env.ddr.line_reads[line] - reads_before != 1) {
        snprintf(buf, sizeof(buf), "radio %d partial header merged with a pending fill: %d memory reads",
                 r, env.ddr.line_reads[line] - reads_before);
        env.fault(buf);
      }
      // The read misses in partition 0; the write may count as a miss or a hit of the
      // window's partition, and the line may be stored in either partition
      const Counters after = read_counters(env);
      const int pr = win[r].part;
      const int64_t grown = after.occupancy[0] + after.occupancy[pr] - before.occupancy[0] -
                            before.occupancy[pr];
      const int64_t events = after.misses[pr] + after.hits[pr] - before.misses[pr] - before.hits[pr];
      if (grown != 1 || after.misses[0] - before.misses[0] != 1 || events != 1 ||
          after.hits[0] - before.hits[0] != 1) {
        snprintf(buf, sizeof(buf),
                 "radio %d partial header merged with a pending fill: occupancy of partitions 0 "
                 "and %d grew by %lld, %lld events in partition %d (1 and 1 expected)",
                 r, pr, static_cast<long long>(grown), static_cast<long long>(events), pr);
        env.fault(buf);
      }
      cache.part_of[line] = after.occupancy[0] != before.occupancy[0] ? 0 : pr;
      cache.want = after;
    }
    env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  }
  for (int r = 0; r < 3; r++) must_write(env, reg::kStashCfg + reg::kStashStride * r, 1u << 4 | 1u << 16, "STASHr_CFG off");
  env.readback();
  final_flush(env);
}

// Error log

// The log must hold one error of this kind and place; way < 0 leaves the way unchecked
void expect_log(Env& env, const char* what, int kind, int slice, int set, int way, uint64_t line,
                int syndrome = -1, bool overflow = false) {
  const ErrLog log = read_err_log(env);
  uint32_t want_status = 1u | (overflow ? 2u : 0u) | (static_cast<uint32_t>(kind) << 2);
  char buf[300];
  bool bad = (log.status & 0x1F) != want_status;
  bad = bad || static_cast<int>(log.loc & 3) != slice ||
        static_cast<int>((log.loc >> 4) & 0x1FF) != set ||
        (way >= 0 && static_cast<int>((log.loc >> 16) & 0xF) != way);
  bad = bad || log.addr != line * kLineBytes;
  bad = bad || (syndrome >= 0 && static_cast<int>(log.loc >> 24) != syndrome);
  if (bad) {
    snprintf(buf, sizeof(buf),
             "%s: ERR_STATUS %08x ERR_LOC %08x ERR_ADDR %010llx; expected status %02x, slice %d, "
             "set %d, way %d, syndrome %d, address %010llx",
             what, log.status, log.loc, static_cast<unsigned long long>(log.addr), want_status,
             slice, set, way, syndrome, static_cast<unsigned long long>(line * kLineBytes));
    env.fault(buf);
  }
}

// Arms an injection and returns once it has happened; `cause` makes the write
bool inject(Env& env, int slice, bool tag, bool double_bit, int bit_a, int bit_b,
            const std::function<void()>& cause) {
  arm_injection(env, slice, tag, bit_a, bit_b, double_bit);
  cause();
  env.drain();

  // ARM may stay set for 16 cycles after STATUS.IDLE
  if (!injection_done(env, 16)) {
    env.fault("ERR_INJ.ARM still set 16 cycles after the write it was armed for went idle");
    disarm_injection(env);
    return false;
  }
  return true;
}

// A full-line read whose beat `bad_beat` (or none, -1) must be SLVERR
TxnPtr read_line_beats(Env& env, int p, uint64_t line, int bad_beat) {
  TxnPtr t = env.read(p, line * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  t->expect_beats.assign(4, kRespOkay);
  if (bad_beat >= 0) t->expect_beats[bad_beat] = kRespSlverr;
  return t;
}

// Injected data errors on clean and dirty lines: read hits, write hits, victims, write-back
void test_ecc_data(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  const int slice = static_cast<int>(env.seed % 4);
  int tag = 0x40;
  auto fresh = [&](int set) {
    const uint64_t line = line_in(slices_log2, slice, set, static_cast<uint64_t>(tag));
    tag = static_cast<int>(line >> 9) + 1;
    return line;
  };
  auto reads_of = [&](uint64_t line) {
    return env.ddr.line_reads.count(line) ? env.ddr.line_reads[line] : 0;
  };

  // Single error in word 1 of a line filled by a read: corrected on every read hit
  env.note("single-bit error on a filled clean line of slice %d", slice);
  const uint64_t a = fresh(10);
  inject(env, slice, false, false, 64 + 5, 0, [&] { env.read(0, a * kLineBytes, 3, 4, kBurstIncr); });
  const uint32_t after_fill = env.apb_read(reg::kErrCount) & 0xFFFF;
  if (after_fill > 1) env.fault("more than one corrected word counted for the fill");
  read_line_beats(env, 1, a, -1);
  read_line_beats(env, 2, a, -1);
  env.drain();
  expect_err_counts(env, "two hits of a line with a corrected word", after_fill + 2, 0);
  expect_reg(env, reg::kErrStatus, 1, 0, "ERR_STATUS after corrected errors");
  expect_irq_err(env, false, "corrected errors");

  // A partial write hit reads the half it merges into, and corrects it
  env.write(3, a * kLineBytes + 2, 0, 0, kBurstIncr);
  env.drain();
  read_line_beats(env, 0, a, -1);
  env.drain();
  // The merge counts the corrected word and writes its row back corrected, so the last read
  // finds no error
  expect_err_counts(env, "partial write hit and a read of a corrected line", after_fill + 3, 0);
  clear_err_log(env);

  // Double error in word 2 of a clean line: SLVERR on beat 1, logged, line dropped
  env.note("double-bit error on a clean line");
  const uint64_t b = fresh(20);
  inject(env, slice, false, true, 128 + 3, 128 + 40, [&] { env.read(0, b * kLineBytes, 3, 4, kBurstIncr); });
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
  read_line_beats(env, 1, b, 1);
  env.drain();
  expect_log(env, "double error on a clean line", 0, slice, 20, 0, b);
  expect_err_counts(env, "double error on a clean line", 0, 1);
  expect_irq_err(env, true, "double error on a clean line");
  int before = reads_of(b);
  read_line_beats(env, 2, b, -1);
  env.drain();
  env.note("line %09llx: %d memory reads before the read after the error, %d after",
           static_cast<unsigned long long>(b), before, reads_of(b));
  if (reads_of(b) != before + 1) env.fault("clean line with an uncorrectable word was not dropped");
  must_write(env, reg::kIrqStatus, reg::kIrqErr, "IRQ_STATUS clear ERR");
  expect_irq_err(env, false, "after clearing IRQ_STATUS.ERR");

  // A second error while the log is full sets OVERFLOW and changes nothing else
  const uint64_t c = fresh(30);
  inject(env, slice, false, true, 0, 1, [&] { env.read(0, c * kLineBytes, 3, 4, kBurstIncr); });
  read_line_beats(env, 3, c, 0);
  env.drain();
  expect_log(env, "second error with the log full", 0, slice, 20, 0, b, -1, true);
  expect_irq_err(env, true, "second error with the log full");
  clear_err_log(env);

  // Double error in word 3 of a dirty line: stays poisoned, written back with AWUSER[0]
  env.note("double-bit error on a dirty line");
  const uint64_t d = fresh(40);
  env.ddr.poison_ok.insert(d);
  inject(env, slice, false, true, 192 + 7, 192 + 8, [&] { env.write(4, d * kLineBytes, 3, 4, kBurstIncr); });
  read_line_beats(env, 0, d, 1);
  env.drain();
  expect_log(env, "double error on a dirty line", 0, slice, 40, 0, d);
  before = reads_of(d);
  env.write(1, d * kLineBytes + 24, 0, 2, kBurstIncr);
  env.drain();
  read_line_beats(env, 2, d, 1);
  env.drain();
  if (reads_of(d) != before) env.fault("dirty poisoned line was dropped");

  // Clean it: the write-back carries poison, and the other words reach DRAM
  MaintCmd cmd;
  cmd.op = kOpClean;
  cmd.scope = kScopeRange;
  cmd.first = cmd.last = d * kLineBytes;
  const size_t poisoned = env.ddr.poison_log.size();
  uint64_t start = maint_start(env, cmd);
  uint64_t done = maint_wait(env, "clean of a poisoned line");
  env.model.unpin(start);
  if (env.ddr.poison_log.size() != poisoned + 1 || env.ddr.poison_log.back().first != d) {
    env.fault("poisoned dirty line written back without AWUSER[0]");
  }
  {
    const LineData dram = env.ddr.read_line(d);
    for (int i = 0; i < kLineBytes; i++) {
      if (i >= 24 && i < 32) continue;
      if (!env.model.legal_between(d * kLineBytes + i, start, done).count(dram[i])) {
        env.fault("good word of a poisoned line wrong in DRAM");
        break;
      }
    }
  }

  // A write of the whole word clears the poison
  env.write(3, d * kLineBytes + 24, 0, 3, kBurstIncr);
  env.drain();
  read_line_beats(env, 4, d, -1);
  env.drain();
  start = maint_start(env, cmd);
  maint_wait(env, "clean of a repaired line");
  env.model.unpin(start);
  if (env.ddr.poison_log.size() != poisoned + 1) env.fault("repaired line written back poisoned");
  clear_err_log(env);

  // A poisoned dirty victim: evicted through a one-way partition, written back poisoned
  env.note("poisoned dirty victim");
  const uint64_t e = fresh(50);
  env.ddr.poison_ok.insert(e);
  inject(env, slice, false, true, 256 + 9, 256 + 10, [&] { env.write(0, e * kLineBytes, 3, 4, kBurstIncr); });
  must_write(env, reg::kPartMask0 + 4 * 7, 1, "PART_MASK7");
  const size_t before_victim = env.ddr.poison_log.size();
  env.read(1, fresh(50) * kLineBytes, 3, 4, kBurstIncr, -1, 7);
  env.drain();
  must_write(env, reg::kPartMask0 + 4 * 7, 0xFFFF, "PART_MASK7");
  int written = 0;
  for (const auto& [line, strobes] : env.ddr.write_log) written += line == e;
  env.note("line %09llx: %d writes reach DRAM, %zu poisoned writes so far", static_cast<unsigned long long>(e),
           written, env.ddr.poison_log.size());
  if (env.ddr.poison_log.size() != before_victim + 1) env.fault("poisoned victim not written back with AWUSER[0]");
  // Check bits only were flipped, so the data in DRAM is whole
  dram_check_between(env, {e}, env.cycle, env.cycle, "victim with poisoned check bits");
  clear_err_log(env);
  final_flush(env);
}

// Tag errors: parity and uncorrectable meta code make the way miss and are logged
void test_ecc_tag(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  const int slice = static_cast<int>(env.rng() % (1u << slices_log2));
  int tag = 0x80;
  struct Case {
    const char* name;
    bool double_bit;
    int bit_a;
    int bit_b;
    bool dirty;
    bool error;
  };
  const Case cases[] = {
      {"tag parity bit", false, 20, 0, false, true},
      {"tag parity bit of a dirty line", false, 20, 0, true, true},
      {"meta code, two bits", true, 7, 6, false, true},
      {"meta code, one bit (corrected)", false, 8, 0, false, false},
  };
  int set = 60;
  for (const Case& k : cases) {
    env.note("tag injection: %s", k.name);
    clear_err_log(env);
    const uint64_t line = line_in(slices_log2, slice, set, static_cast<uint64_t>(tag));
    tag = static_cast<int>(line >> 9) + 1;
    const Counters before = read_counters(env);
    const LineData old = env.ddr.read_line(line);
    inject(env, slice, true, k.double_bit, k.bit_a, k.bit_b, [&] {
      if (k.dirty) {
        env.write(0, line * kLineBytes, 3, 4, kBurstIncr);
      } else {
        env.read(0, line * kLineBytes, 3, 4, kBurstIncr);
      }
    });
    const int reads = env.ddr.line_reads.count(line) ? env.ddr.line_reads[line] : 0;
    const uint64_t writes = env.ddr.writes;
    // A dropped dirty line loses its data: DRAM's older data comes back
    if (k.error && k.dirty) env.model.set_line(line, old);
    env.read(1, line * kLineBytes, 3, 4, kBurstIncr);
    env.drain();
    const int again = env.ddr.line_reads.count(line) ? env.ddr.line_reads[line] : 0;
    if ((again != reads) != k.error) {
      char buf[160];
      snprintf(buf, sizeof(buf), "%s: the way %s", k.name, k.error ? "still hit" : "missed");
      env.fault(buf);
    }
    if (k.error && env.ddr.writes != writes) env.fault("line with a tag error written back");
    if (k.error) {
      expect_log(env, k.name, 1, slice, set, 0, line);
      const uint32_t loc = env.apb_read(reg::kErrLoc);
      if (k.bit_a == 20 && !((loc >> 24) & 1)) env.fault("tag parity error without SYNDROME bit 0");
      expect_err_counts(env, k.name, 0, 1);
    } else {
      expect_reg(env, reg::kErrStatus, 1, 0, k.name);
    }
    expect_irq_err(env, k.error, k.name);
    Counters want = before;
    want.occupancy = read_counters(env).occupancy;
    const int64_t total = std::accumulate(want.occupancy.begin(), want.occupancy.end(), int64_t{0});
    const int64_t was = std::accumulate(before.occupancy.begin(), before.occupancy.end(), int64_t{0});
    if (total != was + 1) {
      char buf[160];
      snprintf(buf, sizeof(buf), "%s: occupancy %lld after one line was installed into %lld", k.name,
               static_cast<long long>(total), static_cast<long long>(was));
      env.fault(buf);
    }
    set += 7;
  }
  clear_err_log(env);
  final_flush(env);
}

// Memory read and write errors from the DDR model, and errors of several slices at once
void test_mem_errors(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");

  // Memory read error: SLVERR on every beat, logged with RRESP
  const int slice = static_cast<int>(env.seed % 4);
  const uint64_t r = line_in(slices_log2, slice, 77, 0x33);
  env.ddr.set_error(r, true, env.cycle, 1);
  TxnPtr rd = env.read(0, r * kLineBytes, 3, 4, kBurstIncr);
  rd->expect_resp = kRespSlverr;
  env.drain();
  env.ddr.set_error(r, false, env.cycle);
  expect_log(env, "memory read error", 2, slice, 77, 0, r, kRespSlverr);
  expect_err_counts(env, "memory read error", 0, 1);
  expect_irq_err(env, true, "memory read error");
  clear_err_log(env);

  // Memory write error on a write-back: logged with BRESP, MAINT_DONE still raised
  const uint64_t w = line_in(slices_log2, slice, 88, 0x44);
  env.write(1, w * kLineBytes, 3, 4, kBurstIncr);
  env.drain();
  env.ddr.set_write_error(w, true);
  MaintCmd cmd;
  cmd.op = kOpClean;
  cmd.scope = kScopeRange;
  cmd.first = cmd.last = w * kLineBytes;
  uint64_t start = maint_start(env, cmd);
  maint_wait(env, "clean with a failing write-back");
  env.model.unpin(start);
  env.drain();
  env.ddr.set_write_error(w, false);
  if (env.ddr.write_errors == 0) env.fault("no write-back reached the failing line");
  expect_log(env, "memory write error", 3, slice, 88, 0, w, kRespSlverr);
  expect_err_counts(env, "memory write error", 0, 1);
  expect_irq_err(env, true, "memory write error");
  clear_err_log(env);
  // Rewrite the line so the final flush puts it in DRAM
  env.write(2, w * kLineBytes, 3, 4, kBurstIncr);
  env.drain();

  // Poisoned dirty lines in every slice, read in the same cycle from four ports
  std::vector<uint64_t> lines;
  for (int h = 0; h < 4; h++) {
    lines.push_back(line_in(slices_log2, h, 99, 0x55));
    env.ddr.poison_ok.insert(lines.back());
    inject(env, h, false, true, 3, 4, [&] { env.write(4, lines.back() * kLineBytes, 3, 4, kBurstIncr); });
  }
  clear_err_log(env);
  for (int h = 0; h < 4; h++) read_line_beats(env, h, lines[h], 0);
  env.drain();
  const ErrLog log = read_err_log(env);
  const int logged = static_cast<int>(log.loc & 3);
  env.note("four uncorrectable reads together: slice %d logged, ERR_STATUS %08x", logged, log.status);
  expect_log(env, "errors of four slices together", 0, logged, 99, 0, lines[logged], -1, true);
  expect_err_counts(env, "errors of four slices together", 0, 4);
  expect_irq_err(env, true, "errors of four slices together");
  clear_err_log(env);

  // Repair the words so the final flush writes whole lines
  for (int h = 0; h < 4; h++) env.write(0, lines[h] * kLineBytes, 3, 4, kBurstIncr);
  env.drain();
  final_flush(env);
}

// IRQ_STATUS bits stay set when other registers are written with the bit's value
void test_irq_sticky(Env& env) {
  if (!bring_up(env, true, 2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr | reg::kIrqMaintDone, "IRQ_ENABLE");
  const uint64_t line = 0x1234567;
  env.ddr.set_error(line, true, env.cycle);
  TxnPtr rd = env.read(0, line * kLineBytes, 3, 4, kBurstIncr);
  rd->expect_resp = kRespSlverr;
  env.drain();
  env.ddr.set_error(line, false, env.cycle);
  expect_irq_err(env, true, "memory read error");

  // Start a clean so MAINT_DONE is set as well, without clearing it
  MaintCmd cmd;
  cmd.op = kOpClean;
  const uint64_t start = maint_start(env, cmd);
  const uint64_t begin = env.cycle;
  while (!env.hung && !(env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) &&
         env.cycle - begin < 150000) {
    env.run(16);
  }
  env.model.unpin(start);
  expect_reg(env, reg::kIrqStatus, 3, 3, "IRQ_STATUS with both bits set");
  if (!env.pins.irq_err || !env.pins.irq_maint) env.fault("interrupt outputs low with both bits set");

  // Writes elsewhere whose data holds ones in bits 1:0
  struct Poke {
    uint16_t addr;
    uint32_t value;
  };
  const Poke pokes[] = {
      {reg::kPartMask0, 0xFFFF},
      {static_cast<uint16_t>(reg::kPartMask0 + 4), 0x0003},
      {reg::kIrqEnable, 0x3},
      {reg::kScCfg, 13u | (4u << 8)},
      {reg::kCtrl, ctrl_of(2, false)},
      {reg::kMaintSel, 0x3},
      {reg::kErrInjBits, 0x3},
      {reg::kErrStatus, 0x3},
      {reg::kErrCount, 0x3},
      {reg::kCntClear, 0x1},
      {reg::kStashBaseLo, 0x3000},
      {reg::kMaintStartLo, 0x3},
  };
  for (const Poke& poke : pokes) {
    env.apb_write(poke.addr, poke.value);
    char what[64];
    snprintf(what, sizeof(what), "IRQ_STATUS after writing %08x to %03x", poke.value, poke.addr);
    expect_reg(env, reg::kIrqStatus, 3, 3, what);
    if (!env.pins.irq_err || !env.pins.irq_maint) env.fault(std::string(what) + ": output fell");
  }

  // Write one to clear, one bit at a time; IRQ_ENABLE masks the outputs only
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  env.run(2);
  if (env.pins.irq_err) env.fault("o_irq_err high with IRQ_ENABLE.ERR clear");
  expect_reg(env, reg::kIrqStatus, 3, 3, "IRQ_STATUS with ERR masked");
  must_write(env, reg::kIrqStatus, reg::kIrqErr, "IRQ_STATUS clear ERR");
  env.run(2);
  expect_reg(env, reg::kIrqStatus, 3, reg::kIrqMaintDone, "IRQ_STATUS after clearing ERR");
  if (!env.pins.irq_maint) env.fault("o_irq_maint fell when ERR was cleared");
  must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS clear MAINT_DONE");
  env.run(2);
  expect_reg(env, reg::kIrqStatus, 3, 0, "IRQ_STATUS after clearing both");
  if (env.pins.irq_err || env.pins.irq_maint) env.fault("interrupt output high after clearing");
  clear_err_log(env);
  final_flush(env);
}

// PSLVERR rules of the commands while a command or a CAR walk runs
void test_regs_commands(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 1) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  const int slices = 1 << slices_log2;

  // Set/way on a slice that is not enabled
  MaintCmd cmd;
  cmd.scope = kScopeSetWay;
  cmd.slice = slices;
  if (slices < 4) {
    must_write(env, reg::kMaintSel, static_cast<uint32_t>(slices) << 20, "MAINT_SEL");
    must_refuse(env, reg::kMaintCmd, 1u | (2u << 4) | reg::kMaintStart, "set/way on a slice not enabled");
  }
  cmd.op = kOpClean;
  cmd.slice = slices - 1;
  const uint64_t first = maint_start(env, cmd);
  if (!maint_wait(env, "set/way on the last slice")) return;
  env.model.unpin(first);

  // A second START while a whole-cache command runs is refused
  TrafficShape shape;
  shape.lines = 2048;
  shape.write_pct = 100;
  push_random(env, 100, shape);
  env.drain();
  cmd = MaintCmd();
  cmd.op = kOpClean;
  const uint64_t start = maint_start(env, cmd);
  expect_reg(env, reg::kMaintCmd, reg::kMaintBusy, reg::kMaintBusy, "MAINT_CMD.BUSY while running");
  expect_reg(env, reg::kStatus, reg::kStatusMaintBusy, reg::kStatusMaintBusy, "STATUS.MAINT_BUSY");
  bool err = false;
  env.apb_read(reg::kMaintCmd, &err);
  if (env.apb_write(reg::kMaintCmd, 2u | (3u << 4) | reg::kMaintStart)) {
    env.fault("MAINT_CMD.START accepted while a command runs");
  }
  maint_wait(env, "whole-cache clean");
  env.model.unpin(start);
  expect_reg(env, reg::kMaintCmd, reg::kMaintBusy, 0, "MAINT_CMD.BUSY after done");
  expect_reg(env, reg::kStatus, reg::kStatusMaintBusy, 0, "STATUS.MAINT_BUSY after done");

  // CAR: misaligned base, then the rules while busy and while live
  const CarWindow w = car_window(slices_log2, 2, 4, 0x8000000ULL);
  must_write(env, reg::kCarCtrl, 2u | (4u << 12), "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, w.base + w.size / 2, "CAR_BASE misaligned");
  must_refuse(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER with a misaligned base");
  write_addr(env, reg::kCarBaseLo, w.base, "CAR_BASE");
  must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER");
  const uint32_t status = env.apb_read(reg::kStatus);
  if (status & reg::kStatusCarBusy) {
    must_refuse(env, reg::kCarCtrl, 1, "CAR_CTRL while CAR is busy");
    must_refuse(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT while CAR is busy");
    must_refuse(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER while CAR is busy");
  } else {
    env.fault("STATUS.CAR_BUSY not set right after CAR_CMD.ENTER");
  }
  if (!maint_wait(env, "CAR entry")) return;
  env.model.car_live(w.base, w.size, env.cycle);
  const LineData zero{};
  for (uint64_t line : w.lines()) env.model.set_line(line, zero);
  must_refuse(env, reg::kCarCtrl, 1, "CAR_CTRL while CAR is live");
  must_refuse(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER while CAR is live");
  must_refuse(env, reg::kCarCmd, reg::kCarEnter | reg::kCarExit, "CAR_CMD with both bits");
  expect_reg(env, reg::kCarCmd, 0xFFFFFFFF, 0, "CAR_CMD reads zero");

  // Maintenance while CAR is live skips the locked ways
  push_random(env, 20, window_shape(w.base, w.size));
  env.drain();
  cmd = MaintCmd();
  cmd.op = kOpCleanInval;
  const uint64_t reads = env.ddr.reads;
  uint64_t s2 = maint_start(env, cmd);
  maint_wait(env, "clean-and-invalidate with CAR live");
  env.model.unpin(s2);
  for (uint64_t line : w.lines()) {
    if (env.rng() % 16 == 0) env.read(0, line * kLineBytes, 3, 4, kBurstIncr);
  }
  env.drain();
  if (env.ddr.reads != reads) env.fault("maintenance dropped a line of the live CAR window");

  // Keep exit; the registers are writable again
  must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT");
  env.model.car_end(env.cycle);
  must_refuse(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT with no window live");
  must_write(env, reg::kCarCtrl, 1, "CAR_CTRL after exit");
  final_flush(env);
}

// A line of the live window lost to a tag error while memory is not ready: the miss inside
// the window is answered with SLVERR, causes no memory traffic and allocates nothing
void test_car_lost_line(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2, false)) return;
  end_check_options().tag_errors = true;
  if (!audit_available || !audit_available()) {
    env.fault("the backdoor is needed to find the corrupted window line");
    return;
  }
  const int slice = static_cast<int>(env.seed % (1u << slices_log2));
  const CarWindow w = car_window(slices_log2, 1, 2, 0x20000000ULL + (env.seed << 21));

  // Flip tag bit 0 of the first entry the entry walk writes in the slice
  must_write(env, reg::kErrInjBits, 21, "ERR_INJ_BITS");
  must_write(env, reg::kErrInj, 1u | 2u | (static_cast<uint32_t>(slice) << 2), "ERR_INJ");
  if (!car_enter(env, w, kExitKeep)) return;
  if (env.apb_read(reg::kErrInj) & 1) {
    env.fault("ERR_INJ.ARM still set after the CAR preset");
    return;
  }

  // Find the window line whose stored tag took the flip. A later lookup of its set may
  // already have found the error and invalidated the way.
  uint64_t lost = 0;
  int lost_set = -1;
  for (uint64_t line : w.lines()) {
    if (static_cast<int>(slice_of(line, slices_log2)) != slice) continue;
    const int set = static_cast<int>(line & (kSets - 1));
    const AuditTag entry = audit_tag(slice, set, 0);
    if (!entry.valid || entry.tag != static_cast<uint32_t>(line >> 9)) {
      if (lost_set >= 0) env.fault("more than one window line corrupted by one injection");
      lost = line;
      lost_set = set;
    }
  }
  if (lost_set < 0) {
    env.fault("no window line took the tag injection");
    return;
  }
  env.note("window line %010llx of set %d lost its tag", static_cast<unsigned long long>(lost * kLineBytes),
           lost_set);

  // The lost line misses inside the live window before memory-ready: SLVERR, twice
  const Counters before = read_counters(env);
  for (int i = 0; i < 2; i++) {
    TxnPtr rd = env.read(i, lost * kLineBytes, 3, 4, kBurstIncr);
    rd->expect_resp = kRespSlverr;
    TxnPtr wr = env.write(i, lost * kLineBytes + 16, 0, 4, kBurstIncr);
    wr->expect_resp = kRespSlverr;
    if (!env.drain()) return;
  }
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");
  expect_log(env, "tag error on a window line", 1, slice, lost_set, -1,
             ((lost >> 9) ^ 1) << 9 | static_cast<uint64_t>(lost_set));
  const Counters after = read_counters(env);
  const int64_t was = std::accumulate(before.occupancy.begin(), before.occupancy.end(), int64_t{0});
  const int64_t now = std::accumulate(after.occupancy.begin(), after.occupancy.end(), int64_t{0});
  const int64_t window = static_cast<int64_t>(w.lines().size());
  if (was != window - 1 || now != was) {
    char buf[160];
    snprintf(buf, sizeof(buf), "occupancy %lld, then %lld after the misses; %lld expected",
             static_cast<long long>(was), static_cast<long long>(now),
             static_cast<long long>(window - 1));
    env.fault(buf);
  }

  // The rest of the window still works without memory
  TrafficShape inside = window_shape(w.base, w.size);
  inside.pool.clear();
  for (uint64_t line : w.lines()) {
    if (line != lost) inside.pool.push_back(line);
  }
  push_random(env, 20, inside);
  if (!env.drain()) return;
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");
  env.model.set_line(lost, env.ddr.read_line(lost));
}

TestRegistrar reg_counters("counters", test_counters);
TestRegistrar reg_zero_strobe("zero_strobe", test_zero_strobe);
TestRegistrar reg_resp_order("resp_order", test_resp_order);
TestRegistrar reg_maint_scopes("maint_scopes", test_maint_scopes);
TestRegistrar reg_maint_directed("maint_directed", test_maint_directed);
TestRegistrar reg_car_boot("car_boot", test_car_boot);
TestRegistrar reg_car_entry_cached("car_entry_cached", test_car_entry_cached);
TestRegistrar reg_car_exit_keep_stream("car_exit_keep_stream", test_car_exit_keep_stream);
TestRegistrar reg_stash_classify("stash_classify", test_stash_classify);
TestRegistrar reg_ecc_data("ecc_data", test_ecc_data);
TestRegistrar reg_ecc_tag("ecc_tag", test_ecc_tag);
TestRegistrar reg_mem_errors("mem_errors", test_mem_errors);
TestRegistrar reg_irq_sticky("irq_sticky", test_irq_sticky);
TestRegistrar reg_regs_commands("regs_commands", test_regs_commands);
TestRegistrar reg_car_lost_line("car_lost_line", test_car_lost_line);

}  // namespace
