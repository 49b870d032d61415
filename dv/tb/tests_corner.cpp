// Corner-case tests at the top level

#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <set>

#include "axi_util.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kWays = 16;
constexpr int kSets = 512;

uint32_t ctrl_value(bool enable, int slices_log2, bool plru) {
  return (enable ? reg::kCtrlEnable : 0) | (static_cast<uint32_t>(slices_log2) << 1) |
         (plru ? reg::kCtrlPolicy : 0);
}

uint32_t random_mask(Env& env) {
  switch (env.rng() % 4) {
    case 0:
      return 1u << (env.rng() % kWays);
    case 1:
      return (1u << (env.rng() % kWays)) | (1u << (env.rng() % kWays));
    case 2:
      return 0xFFFF;
    default: {
      const uint32_t mask = static_cast<uint32_t>(env.rng() & 0xFFFF);
      return mask ? mask : 0x0001;
    }
  }
}

// Kinds of access drawn by pool_txn
struct Mix {
  int full_write = 15;
  int partial_write = 20;
  int narrow_write = 10;
  int fixed_write = 5;
  int wrap_write = 5;
  int fixed_read = 5;
  int wrap_read = 5;
  int empty_write = 2;
  // The rest are INCR reads
};

// One access that stays inside one line of the pool
TxnPtr pool_txn(Env& env, int p, const std::vector<uint64_t>& pool, const Mix& mix, uint8_t part,
                bool partial_only = false) {
  const uint64_t base = pool[env.rng() % pool.size()] * kLineBytes;
  int pick = static_cast<int>(env.rng() % 100);
  auto take = [&pick](int share) {
    const bool hit = pick < share;
    pick -= share;
    return hit;
  };
  if (take(mix.full_write)) {
    if (!partial_only) return env.write(p, base, 3, 4, kBurstIncr, -1, part, true);
    return env.write(p, base + 16, 1, 4, kBurstIncr, -1, part, false);
  }
  if (take(mix.partial_write)) {
    const int size = 4;
    const uint64_t offset = (env.rng() % 4) * 16;
    const int len = static_cast<int>(env.rng() % ((64 - offset) / 16));
    const int capped = partial_only ? std::min(len, 2) : len;
    return env.write(p, base + offset, capped, size, kBurstIncr, -1, part, false);
  }
  if (take(mix.narrow_write)) {
    const int size = static_cast<int>(env.rng() % 4);
    const uint64_t bytes = 1ULL << size;
    const uint64_t offset = (env.rng() % 64) & ~(bytes - 1);
    const int room = static_cast<int>((64 - offset) / bytes);
    int len = static_cast<int>(env.rng() % std::min(room, 8));
    if (partial_only && (len + 1) * bytes >= 64) len = 0;
    return env.write(p, base + offset + (env.rng() % bytes), len, size, kBurstIncr, -1, part,
                     (env.rng() % 2) == 0);
  }
  if (take(mix.fixed_write)) {
    const int size = static_cast<int>(env.rng() % 5);
    const uint64_t offset = (env.rng() % 64) & ~((1ULL << size) - 1);
    const uint64_t skew = (env.rng() % 2) ? env.rng() % (1ULL << size) : 0;
    return env.write(p, base + offset + skew, static_cast<int>(env.rng() % 16), size, kBurstFixed,
                     -1, part, (env.rng() % 2) == 0);
  }
  if (take(mix.empty_write)) {
    TxnPtr t = env.write(p, base, static_cast<int>(env.rng() % 4), 4, kBurstIncr, -1, part);
    for (auto& strobes : t->wstrb) strobes = 0;
    return t;
  }
  if (take(mix.wrap_write)) {
    static const int kLens[] = {1, 3, 7, 15};
    int len = kLens[env.rng() % 4];
    int size = static_cast<int>(env.rng() % 5);
    while ((len + 1) << size > 64) size--;
    if (partial_only && ((len + 1) << size) == 64) size--;
    const uint64_t offset = (env.rng() % 64) & ~((1ULL << size) - 1);
    return env.write(p, base + offset, len, size, kBurstWrap, -1, part, (env.rng() % 2) == 0);
  }
  if (take(mix.fixed_read)) {
    const int size = static_cast<int>(env.rng() % 5);
    const uint64_t offset = (env.rng() % 64) & ~((1ULL << size) - 1);
    return env.read(p, base + offset, static_cast<int>(env.rng() % 16), size, kBurstFixed, -1,
                    part);
  }
  if (take(mix.wrap_read)) {
    static const int kLens[] = {1, 3, 7, 15};
    const int len = kLens[env.rng() % 4];
    int size = static_cast<int>(env.rng() % 5);
    while ((len + 1) << size > 64) size--;
    const uint64_t offset = (env.rng() % 64) & ~((1ULL << size) - 1);
    return env.read(p, base + offset, len, size, kBurstWrap, -1, part);
  }
  const int size = static_cast<int>(env.rng() % 5);
  const uint64_t bytes = 1ULL << size;
  const uint64_t offset = (env.rng() % 64) & ~(bytes - 1);
  const int room = static_cast<int>((64 - offset) / bytes);
  return env.read(p, base + offset + (env.rng() % bytes), static_cast<int>(env.rng() % room), size,
                  kBurstIncr, -1, part);
}

void push_pool(Env& env, int per_port, const std::vector<uint64_t>& pool, const Mix& mix,
               bool random_part = true) {
  for (int i = 0; i < per_port; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const uint8_t part = random_part ? static_cast<uint8_t>(env.rng() % 8) : 0;
      pool_txn(env, p, pool, mix, part);
    }
  }
}

// Run until every port is idle, calling `poke` every `period` cycles
template <typename Poke>
void run_with(Env& env, int period_min, int period_max, Poke poke) {
  while (!env.hung && any_port_busy(env)) {
    env.run(period_min + env.rng() % (period_max - period_min + 1));
    poke();
  }
}

// Push every line of the given sets out of the cache: for each way, a one-way mask of a
// spare partition and one fresh read per set
void evict_sets(Env& env, int slices_log2, int slice, const std::vector<int>& sets,
                uint64_t fresh_tag, int spare_part = 7) {
  env.note("evicting %zu sets way by way", sets.size());
  std::vector<std::vector<uint64_t>> fresh;
  for (int set : sets) fresh.push_back(slice_set_lines(slices_log2, slice, set, kWays, fresh_tag));
  for (int way = 0; way < kWays && !env.hung; way++) {
    set_mask(env, spare_part, 1u << way);
    for (size_t s = 0; s < sets.size(); s++) {
      env.read(0, fresh[s][way] * kLineBytes, 3, 4, kBurstIncr, -1, spare_part);
    }
    env.drain();
  }
  set_mask(env, spare_part, 0xFFFF);
}

// Replacement state of one set, as the specification defines it, for serial accesses
class SetModel {
 public:
  struct Way {
    bool valid = false;
    uint64_t line = 0;
    bool dirty = false;
  };

  int find(uint64_t line) const {
    for (int w = 0; w < kWays; w++) {
      if (ways[w].valid && ways[w].line == line) return w;
    }
    return -1;
  }

  void touch(int way) {
    if (plru) {
      point_away(way);
    } else {
      repl &= ~(3u << (2 * way));
    }
  }

  int choose(uint32_t candidates) {
    for (int w = 0; w < kWays; w++) {
      if (((candidates >> w) & 1) && !ways[w].valid) return w;
    }
    if (plru) return walk(candidates);
    int top = 0;
    for (int w = 0; w < kWays; w++) {
      if ((candidates >> w) & 1) top = std::max(top, rrpv(w));
    }
    if (top < 3) {
      for (int w = 0; w < kWays; w++) {
        if ((candidates >> w) & 1) set_rrpv(w, rrpv(w) + 3 - top);
      }
    }
    for (int w = 0; w < kWays; w++) {
      if (((candidates >> w) & 1) && rrpv(w) == 3) return w;
    }
    return -1;
  }

  void install(int way, uint64_t line, bool dirty) {
    ways[way] = Way{true, line, dirty};
    if (plru) {
      point_away(way);
    } else {
      set_rrpv(way, 2);
    }
  }

  std::array<Way, kWays> ways{};
  uint32_t repl = 0;
  bool plru = false;

 private:
  int rrpv(int way) const { return static_cast<int>((repl >> (2 * way)) & 3); }
  void set_rrpv(int way, int value) {
    repl = (repl & ~(3u << (2 * way))) | (static_cast<uint32_t>(value) << (2 * way));
  }

  void point_away(int way) {
    int node = 0;
    int lo = 0;
    int hi = kWays;
    while (hi - lo > 1) {
      const int mid = (lo + hi) / 2;
      const bool lower = way < mid;
      if (lower) {
        repl |= 1u << node;
        node = 2 * node + 1;
        hi = mid;
      } else {
        repl &= ~(1u << node);
        node = 2 * node + 2;
        lo = mid;
      }
    }
  }

  int walk(uint32_t candidates) const {
    int node = 0;
    int lo = 0;
    int hi = kWays;
    auto any = [candidates](int from, int to) {
      for (int w = from; w < to; w++) {
        if ((candidates >> w) & 1) return true;
      }
      return false;
    };
    while (hi - lo > 1) {
      const int mid = (lo + hi) / 2;
      bool lower = ((repl >> node) & 1) == 0;
      if (lower && !any(lo, mid)) lower = false;
      if (!lower && !any(mid, hi)) lower = true;
      if (lower) {
        node = 2 * node + 1;
        hi = mid;
      } else {
        node = 2 * node + 2;
        lo = mid;
      }
    }
    return lo;
  }
};

// Tests

// Five ports on a few lines of three sets of one slice: enabled, disabled, one-way masks
void test_hot_set(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  const int slice = static_cast<int>(env.seed % (1u << slices_log2));
  if (!bring_up(env, true, slices_log2)) return;
  stress_knobs(env);
  env.ddr.knobs.lat_max = 200;
  for (auto& bfm : env.port) bfm->knobs.w_first = 30;
  std::vector<uint64_t> pool = slice_set_lines(slices_log2, slice, 37, 20, 1);
  for (uint64_t line : slice_set_lines(slices_log2, slice, 38, 6, 1)) pool.push_back(line);
  for (uint64_t line : slice_set_lines(slices_log2, slice, 300, 4, 1)) pool.push_back(line);
  env.note("%zu lines in three sets of slice %d of %d", pool.size(), slice, 1 << slices_log2);
  const Mix mix;

  // Enabled, then disabled while the first traffic is in flight
  push_pool(env, 60, pool, mix);
  env.run(400);
  env.note("disabling the cache under traffic");
  push_pool(env, 40, pool, mix);
  must_write(env, reg::kCtrl, ctrl_value(false, slices_log2, false), "CTRL");
  env.run(600);

  // Enabled again with every partition on one way, some sharing it
  env.note("enabling with one-way masks under traffic");
  for (int part = 0; part < 8; part++) set_mask(env, part, 1u << (part % 5));
  must_write(env, reg::kCtrl, ctrl_value(true, slices_log2, false), "CTRL");
  push_pool(env, 60, pool, mix);
  if (!env.drain()) return;
  env.note("%llu reads and %llu writes done, %llu memory reads and %llu memory writes",
           static_cast<unsigned long long>(env.reads_done),
           static_cast<unsigned long long>(env.writes_done),
           static_cast<unsigned long long>(env.ddr.reads),
           static_cast<unsigned long long>(env.ddr.writes));
  env.readback();

  // Every line leaves the cache: DRAM must hold the last data
  for (int part = 0; part < 8; part++) set_mask(env, part, 0xFFFF);
  evict_sets(env, slices_log2, slice, {37, 38, 300}, 4096);
  dram_check_now(env, pool, "after eviction");
}

// Random traffic on four conflicting sets of every slice under back-pressure, with no
// register writes: the traffic of masks_under_traffic alone
void test_conflict_stress(Env& env) {
  if (!bring_up(env, true, 2)) return;
  stress_knobs(env);
  TrafficShape shape;
  shape.lines = 1024;
  shape.conflict_sets = 4;
  shape.random_part = true;
  push_random(env, 200, shape);
  if (!env.drain()) return;
  env.readback();
}

// The same traffic through one slice
void test_conflict_stress_s1(Env& env) {
  if (!bring_up(env, true, 0)) return;
  stress_knobs(env);
  TrafficShape shape;
  shape.lines = 1024;
  shape.conflict_sets = 4;
  shape.random_part = true;
  push_random(env, 200, shape);
  if (!env.drain()) return;
  env.readback();
}

// Every port on one or two lines of one slice: merges, full targets and a long replay queue
void test_one_line(Env& env) {
  const int slices_log2 = static_cast<int>(env.seed % 3);
  if (!bring_up(env, true, slices_log2)) return;
  stress_knobs(env);
  env.ddr.knobs.lat_min = 200;
  env.ddr.knobs.lat_max = 400;
  for (auto& bfm : env.port) {
    bfm->knobs.ar_gap = 0;
    bfm->knobs.aw_gap = 0;
    bfm->knobs.w_first = 20;
  }
  const std::vector<uint64_t> lines = slice_set_lines(slices_log2, 0, 77, 2, 1);
  const Mix mix;
  for (int round = 0; round < 3 && !env.hung; round++) {
    const std::vector<uint64_t> pool(lines.begin(), lines.begin() + 1 + round % 2);
    push_pool(env, 50, pool, mix);
    if (round == 1) set_mask(env, static_cast<int>(env.rng() % 8), 1u << (env.rng() % kWays));
    if (round == 2) {
      env.run(200);
      must_write(env, reg::kCtrl, ctrl_value(false, slices_log2, false), "CTRL");
      env.run(300);
      must_write(env, reg::kCtrl, ctrl_value(true, slices_log2, false), "CTRL");
    }
    if (!env.drain()) return;
  }
  env.readback();
}

// Partial-write hits (read-modify-write) and read hits on sets of one data bank
void test_bank_conflict(Env& env) {
  const int slice = static_cast<int>(env.seed % 4);
  if (!bring_up(env, true, 2)) return;
  for (auto& bfm : env.port) bfm->knobs.r_stall = 20;
  std::vector<uint64_t> pool;
  for (int i = 0; i < 6; i++) {
    for (uint64_t line : slice_set_lines(2, slice, 3 + 8 * i, 6, 1)) pool.push_back(line);
  }
  warm(env, 0, pool);
  const uint64_t misses = env.ddr.reads;
  Mix mix;
  mix.full_write = 10;
  mix.partial_write = 25;
  mix.narrow_write = 15;
  push_pool(env, 120, pool, mix);
  if (!env.drain()) return;
  if (env.ddr.reads != misses) env.fault("hits on warm lines went to memory");
  env.readback();
}

// A read issued in the cycle after a write's B must see the write, cached or not
void test_b_then_read(Env& env) {
  for (int enable = 1; enable >= 0 && !env.hung; enable--) {
    if (!bring_up(env, enable != 0, 2)) return;
    env.ddr.knobs.lat_min = 60;
    env.ddr.knobs.lat_max = 200;
    env.ddr.knobs.aw_stall = 40;
    env.ddr.knobs.b_lat_min = 50;
    env.ddr.knobs.b_lat_max = 300;
    for (int round = 0; round < 40 && !env.hung; round++) {
      const uint64_t addr = 0x6600000 + static_cast<uint64_t>(env.rng() % 64) * 0x40 +
                            (env.rng() % 2) * 0x20;
      const int len = page_len(addr, static_cast<int>(env.rng() % 12), 4);
      auto wr = env.write(round % kNumPorts, addr, len, 4, kBurstIncr, -1, 0,
                          (env.rng() % 2) == 0);
      if (!env.wait_done(wr)) return;
      for (int p = 0; p < kNumPorts; p++) {
        const uint64_t from = addr + 16 * (env.rng() % (len + 1));
        env.read(p, from, page_len(from, static_cast<int>(env.rng() % 4), 4), 4, kBurstIncr);
      }
      env.run(env.rng() % 40);
    }
    if (!env.drain()) return;
    env.readback();
  }
}

// Allocation way by way against a model of one set, serial accesses, masks and policy
// changing between them
void test_way_alloc(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  const int slices = 1 << slices_log2;
  const int slice = static_cast<int>(env.seed % slices);
  const int set = 200 + static_cast<int>(env.seed);
  if (!bring_up(env, true, slices_log2)) return;
  std::vector<uint64_t> pool = slice_set_lines(slices_log2, slice, set, 22, 1);
  SetModel model;
  std::array<uint32_t, 8> masks;
  masks.fill(0xFFFF);
  int errors = 0;
  int checked = 0;

  auto access = [&](uint64_t line, uint8_t part, bool write, const char* what) {
    if (errors > 0 || env.hung) return;
    const uint64_t reads = env.ddr.reads;
    const uint64_t writes = env.ddr.writes;
    TxnPtr t = write ? env.write(0, line * kLineBytes + 16 * (env.rng() % 4), 0, 4, kBurstIncr, -1,
                                 part, true)
                     : env.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, part);
    if (!env.wait_done(t) || !env.drain()) return;

    int expect_reads = 0;
    int expect_writes = 0;
    int way = model.find(line);
    if (way >= 0) {
      model.touch(way);
      if (write) model.ways[way].dirty = true;
    } else {
      expect_reads = 1;
      way = model.choose(masks[part]);
      if (model.ways[way].valid && model.ways[way].dirty) expect_writes = 1;
      model.install(way, line, write);
    }
    checked++;
    const int got_reads = static_cast<int>(env.ddr.reads - reads);
    const int got_writes = static_cast<int>(env.ddr.writes - writes);
    if (got_reads != expect_reads || got_writes != expect_writes) {
      char buf[256];
      snprintf(buf, sizeof(buf),
               "%s: %s of line %09llx, partition %d, mask %04x, %s: %d memory reads and %d "
               "writes, expected %d and %d (model way %d)",
               what, write ? "write" : "read", static_cast<unsigned long long>(line), part,
               masks[part], model.plru ? "PLRU" : "SRRIP", got_reads, got_writes, expect_reads,
               expect_writes, way);
      env.fault(buf);
      errors++;
    }
  };
  auto mask = [&](int part, uint32_t value) {
    masks[part] = value;
    set_mask(env, part, value);
  };

  // One-way partition: two lines evict each other, another partition's line stays
  mask(1, 1u << 3);
  mask(2, 1u << 5);
  access(pool[0], 2, false, "line B into way 5");
  access(pool[1], 1, false, "line A1 into way 3");
  access(pool[2], 1, false, "line A2 evicts A1");
  access(pool[1], 1, false, "line A1 misses again");
  access(pool[0], 1, false, "line B still hits");
  access(pool[2], 1, true, "line A2 evicts A1 again, dirty");
  access(pool[1], 2, false, "line A1 through partition 2 hits nothing");
  mask(1, 0xFFFF);
  mask(2, 0xFFFF);

  // Random accesses, masks and policy between them
  for (int i = 0; i < 140 && errors == 0 && !env.hung; i++) {
    if (env.rng() % 6 == 0) mask(static_cast<int>(env.rng() % 4), random_mask(env));
    if (env.rng() % 25 == 0) {
      model.plru = !model.plru;
      must_write(env, reg::kCtrl, ctrl_value(true, slices_log2, model.plru), "CTRL");
    }
    const uint64_t line = pool[env.rng() % pool.size()];
    access(line, static_cast<uint8_t>(env.rng() % 4), env.rng() % 3 == 0, "random step");
  }
  env.note("%d accesses checked way by way", checked);
  env.readback();
}

// All 32 MSHRs of one slice busy with secondaries and merges, then ROBs and write trackers
// full behind R and B back-pressure
void test_mshr_exhaust(Env& env) {
  char buf[128];
  const int slice = static_cast<int>(env.seed % 4);
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  for (auto& bfm : env.port) {
    bfm->knobs.r_stall = 50;
    bfm->knobs.b_stall = 50;
  }

  // 160 distinct lines of one slice, each read twice and written once
  std::vector<uint64_t> lines;
  for (uint64_t line = 0x200000; lines.size() < 160; line++) {
    if (slice_of(line, 2) == slice) lines.push_back(line);
  }
  for (size_t i = 0; i < lines.size(); i++) {
    const uint64_t addr = lines[i] * kLineBytes;
    const int p = static_cast<int>(i % kNumPorts);
    env.read(p, addr, 3, 4, kBurstIncr);
    env.read((p + 1) % kNumPorts, addr + 16, 0, 4, kBurstIncr);
    env.read((p + 2) % kNumPorts, addr + 32, 0, 3, kBurstIncr);
    env.write((p + 3) % kNumPorts, addr + 8, 0, 3, kBurstIncr, -1, 0, false);
    env.read((p + 4) % kNumPorts, addr, 3, 4, kBurstIncr);
    env.read(p, addr + 48, 0, 4, kBurstIncr);
  }
  if (!env.drain()) return;
  env.note("slice %d had %llu memory reads open at most (32 MSHRs)", slice,
           static_cast<unsigned long long>(env.ddr.max_slice_reads[slice]));
  if (env.ddr.max_slice_reads[slice] < 32) env.fault("the slice never had 32 misses open");
  if (env.ddr.max_slice_reads[slice] > 32) env.fault("the slice had more than 32 misses open");

  // ROB and write tracker: long bursts, responses held back
  env.note("filling reorder buffers and write trackers");
  for (auto& bfm : env.port) {
    bfm->knobs.r_stall = 100;
    bfm->knobs.b_stall = 100;
  }
  env.ddr.knobs.lat_min = 60;
  env.ddr.knobs.lat_max = 400;
  for (int i = 0; i < 40; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t addr = 0x3000000 + static_cast<uint64_t>(p) * 0x100000 + i * 0x400;
      env.read(p, addr, 15, 4, kBurstIncr, i % 8);
      env.write(p, addr + 0x200, 7, 4, kBurstIncr, i % 8, 0, (i % 3) != 0);
    }
  }
  env.run(2500);
  for (int p = 0; p < kNumPorts; p++) {
    env.note("port %d holds %d reads and %d writes open with R and B stopped", p,
             env.port[p]->reads_open(), env.port[p]->writes_open());
    if (env.port[p]->writes_open() < kMaxOutstanding) {
      env.fault("write tracker did not fill with B stopped");
    }
    if (env.port[p]->reads_open() < 16) env.fault("reorder buffer did not fill with R stopped");
  }
  for (auto& bfm : env.port) {
    bfm->knobs.r_stall = 90;
    bfm->knobs.b_stall = 90;
  }
  env.run(1500);
  for (auto& bfm : env.port) bfm->knobs = PortKnobs{};
  if (!env.drain()) return;

  // 32 single-line and FIXED reads per port fit the reorder buffer: all are accepted
  env.note("32 reads per port with R stopped");
  for (auto& bfm : env.port) bfm->knobs.r_stall = 100;
  for (int i = 0; i < 36; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t addr = 0x3800000 + static_cast<uint64_t>(p) * 0x10000 + i * 0x40;
      if (i % 2) {
        env.read(p, addr, 3, 4, kBurstIncr, i % 4);
      } else {
        env.read(p, addr + 8, 15, 3, kBurstFixed, i % 4);
      }
    }
  }
  env.run(1500);
  for (int p = 0; p < kNumPorts; p++) {
    if (env.port[p]->reads_open() < kMaxOutstanding) {
      snprintf(buf, sizeof(buf), "port %d accepted %d one-line reads with R stopped, expected 32",
               p, env.port[p]->reads_open());
      env.fault(buf);
    }
  }
  for (auto& bfm : env.port) bfm->knobs = PortKnobs{};
  if (!env.drain()) return;
  env.readback();
}

// Whole-page bursts of 64 lines, reads and writes, beside short accesses on the same ports
void test_big_bursts(Env& env) {
  if (!bring_up(env, true, 2)) return;
  stress_knobs(env);
  env.ddr.knobs.lat_max = 200;
  for (int i = 0; i < 12; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t page = 0x4400000 + static_cast<uint64_t>((i * kNumPorts + p) % 7) * 0x1000;
      if (env.rng() % 2) {
        env.read(p, page, 255, 4, kBurstIncr, static_cast<int>(env.rng() % 4));
      } else {
        env.write(p, page, 255, 4, kBurstIncr, static_cast<int>(env.rng() % 4), 0,
                  (env.rng() % 2) == 0);
      }
      for (int k = 0; k < 3; k++) {
        const uint64_t addr = page + (env.rng() % 4096);
        const int size = static_cast<int>(env.rng() % 5);
        const int len = page_len(addr, static_cast<int>(env.rng() % 8), size);
        if (env.rng() % 2) {
          env.read(p, addr, len, size, kBurstIncr, static_cast<int>(env.rng() % 4));
        } else {
          env.write(p, addr, len, size, kBurstIncr, static_cast<int>(env.rng() % 4), 0, false);
        }
      }
    }
  }
  if (!env.drain()) return;
  env.readback();
}

// STATUS.IDLE stays clear while an acknowledged write waits for memory
void test_status_idle(Env& env) {
  if (!bring_up(env, false, 2)) return;
  env.ddr.knobs.aw_stall = 100;
  auto wr = env.write(0, 0x9000, 3, 4, kBurstIncr);
  if (!env.wait_done(wr)) return;
  env.run(50);
  uint32_t status = env.apb_read(reg::kStatus);
  env.note("write acknowledged, its AW held by memory: STATUS %02x", status);
  if (status & reg::kStatusIdle) env.fault("STATUS.IDLE set while a write waits for memory");
  env.ddr.knobs.aw_stall = 0;
  if (!env.drain()) return;
  status = env.apb_read(reg::kStatus);
  if (!(status & reg::kStatusIdle)) env.fault("STATUS.IDLE clear after the write completed");
  if (!(status & reg::kStatusEmpty)) env.fault("STATUS.EMPTY clear with the cache disabled");

  // A read miss in flight
  env.configure(true, 2);
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 300;
  env.read(1, 0xA000, 3, 4, kBurstIncr);
  env.run(100);
  status = env.apb_read(reg::kStatus);
  if (status & reg::kStatusIdle) env.fault("STATUS.IDLE set while a read miss is in flight");
  if (!env.drain()) return;
  status = env.apb_read(reg::kStatus);
  if (status & reg::kStatusEmpty) env.fault("STATUS.EMPTY set with a line cached");
  env.readback();
}

// Every slice's MSHRs busy: 128 memory reads open at once, then every slice evicting dirty
// lines into a full write table
void test_all_slices_full(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  for (int i = 0; i < 40; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      env.read(p, 0x7400000 + static_cast<uint64_t>(i * kNumPorts + p) * 0x40, 3, 4, kBurstIncr);
    }
  }
  if (!env.drain()) return;
  env.note("%llu memory reads open at most", static_cast<unsigned long long>(env.ddr.max_reads_open));
  if (env.ddr.max_reads_open < 128) env.fault("the manager port never had 128 reads open");

  // Full-line writes over-filling four sets of every slice
  env.ddr.knobs.lat_min = 60;
  env.ddr.knobs.lat_max = 400;
  env.ddr.knobs.b_lat_min = 300;
  env.ddr.knobs.b_lat_max = 600;
  env.ddr.knobs.w_stall = 20;
  std::vector<uint64_t> pool;
  for (int slice = 0; slice < 4; slice++) {
    for (int set = 0; set < 4; set++) {
      for (uint64_t line : slice_set_lines(2, slice, 100 + 50 * set, 24, 1)) pool.push_back(line);
    }
  }
  Mix mix;
  mix.full_write = 70;
  mix.partial_write = 10;
  push_pool(env, 120, pool, mix);
  if (!env.drain()) return;
  env.note("%llu memory writes open at most", static_cast<unsigned long long>(env.ddr.max_writes_open));
  if (env.ddr.max_writes_open < 32) env.fault("the write table never held 32 writes");
  env.readback();
}

// Dirty evictions faster than memory takes them: WBB and write table full
void test_wbb_pressure(Env& env) {
  const int slice = static_cast<int>((env.seed + 1) % 4);
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = 300;
  env.ddr.knobs.lat_max = 400;
  env.ddr.knobs.ar_stall = 50;
  env.ddr.knobs.aw_stall = 80;
  env.ddr.knobs.w_stall = 80;
  env.ddr.knobs.b_lat_min = 200;
  env.ddr.knobs.b_lat_max = 400;
  env.ddr.knobs.interleave = true;
  for (auto& bfm : env.port) {
    bfm->knobs.r_stall = 40;
    bfm->knobs.b_stall = 40;
  }
  const std::vector<int> sets = {3, 4, 260, 511};
  std::vector<uint64_t> pool;
  for (int set : sets) {
    for (uint64_t line : slice_set_lines(2, slice, set, 40, 1)) pool.push_back(line);
  }
  Mix mix;
  mix.full_write = 50;
  mix.partial_write = 15;
  mix.narrow_write = 5;
  push_pool(env, 70, pool, mix);
  if (!env.drain()) return;
  env.note("%llu memory writes, %llu open at most", static_cast<unsigned long long>(env.ddr.writes),
           static_cast<unsigned long long>(env.ddr.max_writes_open));
  env.readback();
  env.ddr.knobs = DdrKnobs{};
  evict_sets(env, 2, slice, sets, 8192);
  dram_check_now(env, pool, "after eviction");
}

// Every queue of one slice full at once: MSHRs, replay queue, WBB and write table, with
// hot lines, distinct misses and dirty evictions mixed
void test_all_full(Env& env) {
  const int slice = static_cast<int>(env.seed % 4);
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = 350;
  env.ddr.knobs.lat_max = 400;
  env.ddr.knobs.ar_stall = 60;
  env.ddr.knobs.aw_stall = 85;
  env.ddr.knobs.w_stall = 85;
  env.ddr.knobs.b_lat_min = 100;
  env.ddr.knobs.b_lat_max = 400;
  env.ddr.knobs.interleave = true;
  for (auto& bfm : env.port) {
    bfm->knobs.r_stall = 60;
    bfm->knobs.b_stall = 60;
    bfm->knobs.w_first = 20;
  }
  std::vector<int> sets;
  std::vector<uint64_t> pool;
  for (int i = 0; i < 8; i++) {
    const int set = 400 + 13 * i;
    sets.push_back(set);
    for (uint64_t line : slice_set_lines(2, slice, set, 36, 1)) pool.push_back(line);
  }
  const std::vector<uint64_t> hot(pool.begin(), pool.begin() + 6);
  Mix mix;
  mix.full_write = 35;
  mix.partial_write = 20;
  for (int i = 0; i < 80; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const auto& from = (env.rng() % 4 == 0) ? hot : pool;
      pool_txn(env, p, from, mix, static_cast<uint8_t>(env.rng() % 8));
    }
  }
  if (!env.drain()) return;
  env.note("slice %d: %llu misses open at most, %llu memory writes open at most", slice,
           static_cast<unsigned long long>(env.ddr.max_slice_reads[slice]),
           static_cast<unsigned long long>(env.ddr.max_writes_open));
  env.readback();
  env.ddr.knobs = DdrKnobs{};
  for (auto& bfm : env.port) bfm->knobs = PortKnobs{};
  evict_sets(env, 2, slice, sets, 8192);
  dram_check_now(env, pool, "after eviction");
}

// Masks rewritten every few cycles, policy flips, then a mask shrinks to one way with 32
// partial-write misses pending in one set
void test_mask_churn(Env& env) {
  const int slice = static_cast<int>(env.seed % 4);
  if (!bring_up(env, true, 2)) return;
  stress_knobs(env);
  env.ddr.knobs.lat_max = 200;
  std::vector<uint64_t> pool = slice_set_lines(2, slice, 90, 24, 1);
  for (uint64_t line : slice_set_lines(2, slice, 91, 12, 1)) pool.push_back(line);
  Mix mix;
  push_pool(env, 80, pool, mix);
  bool plru = false;
  int writes = 0;
  run_with(env, 3, 20, [&] {
    set_mask(env, static_cast<int>(env.rng() % 8), random_mask(env));
    writes++;
    if (env.rng() % 8 == 0) {
      plru = !plru;
      must_write(env, reg::kCtrl, ctrl_value(true, 2, plru), "CTRL");
    }
    if (env.rng() % 16 == 0) {
      env.note("cache disabled for a while");
      must_write(env, reg::kCtrl, ctrl_value(false, 2, plru), "CTRL");
      env.run(10 + env.rng() % 60);
      must_write(env, reg::kCtrl, ctrl_value(true, 2, plru), "CTRL");
    }
  });
  env.note("%d mask writes under traffic", writes);
  if (!env.drain()) return;
  env.readback();

  // 32 partial-write misses of partition 5 in one set, then its mask shrinks to way 11
  for (int part = 0; part < 8; part++) set_mask(env, part, 0xFFFF);
  env.ddr.knobs = DdrKnobs{};
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  for (auto& bfm : env.port) bfm->knobs = PortKnobs{};
  const std::vector<uint64_t> lines = slice_set_lines(2, slice, 150, 32, 1);
  for (size_t i = 0; i < lines.size(); i++) {
    env.write(static_cast<int>(i % kNumPorts), lines[i] * kLineBytes + 8 * (i % 7), 0, 3,
              kBurstIncr, -1, 5, true);
  }
  const uint64_t start = env.cycle;
  const uint64_t reads = env.ddr.reads;
  while (env.ddr.reads - reads < 32 && env.cycle - start < 3000 && !env.hung) env.step();
  env.note("%llu misses pending; shrinking the mask to one way",
           static_cast<unsigned long long>(env.ddr.reads - reads));
  if (env.ddr.reads - reads < 32) env.fault("32 misses never reached memory together");
  set_mask(env, 5, 1u << 11);
  if (!env.drain()) return;
  const uint64_t before = env.ddr.reads;
  for (uint64_t line : lines) env.read(1, line * kLineBytes, 3, 4, kBurstIncr, -1, 5);
  if (!env.drain()) return;
  const uint64_t misses = env.ddr.reads - before;
  env.note("re-read of the 32 lines: %llu misses (31 or more expected)",
           static_cast<unsigned long long>(misses));
  if (misses < 31) env.fault("more lines kept in the set than the one-way mask allows");
  env.readback();
}

// Fill errors on many lines at once, with partial writes merged into the failing misses
void test_mem_error_many(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = 100;
  env.ddr.knobs.lat_max = 400;
  env.ddr.knobs.interleave = true;
  for (auto& bfm : env.port) bfm->knobs.b_stall = 30;
  std::vector<uint64_t> bad;
  std::vector<uint64_t> good;
  for (int set : {12, 13}) {
    for (int slice = 0; slice < 4; slice++) {
      for (uint64_t line : slice_set_lines(2, slice, set, 6, 3)) {
        ((line >> 9) % 3 == 0 ? good : bad).push_back(line);
      }
    }
  }
  for (uint64_t line : bad) env.ddr.set_error(line, true, env.cycle, 1 + static_cast<int>(line % 3));
  env.note("%zu lines fail their fills, %zu do not", bad.size(), good.size());
  Mix mix;
  mix.full_write = 10;
  for (int i = 0; i < 60; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      if (env.rng() % 2) {
        pool_txn(env, p, bad, mix, static_cast<uint8_t>(env.rng() % 8), true);
      } else {
        pool_txn(env, p, good, mix, static_cast<uint8_t>(env.rng() % 8));
      }
    }
  }
  if (!env.drain()) return;

  // No failing line can be cached, so DRAM holds every acknowledged byte
  dram_check_now(env, bad, "failed fills");
  for (uint64_t line : bad) env.ddr.set_error(line, false, env.cycle);
  env.run(10);
  env.readback();
}

// A DDR controller that takes an address only after its write data
void test_ddr_aw_after_w(Env& env) {
  const int slice = static_cast<int>(env.seed % 4);
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.aw_after_w = true;
  env.ddr.knobs.lat_min = 60;
  env.ddr.knobs.lat_max = 300;
  env.ddr.knobs.aw_stall = 30;
  env.ddr.knobs.w_stall = 30;
  env.ddr.knobs.interleave = true;
  const std::vector<int> sets = {5, 6};
  std::vector<uint64_t> pool;
  for (int set : sets) {
    for (uint64_t line : slice_set_lines(2, slice, set, 30, 1)) pool.push_back(line);
  }
  Mix mix;
  mix.full_write = 40;
  push_pool(env, 50, pool, mix);
  env.run(1500);
  env.note("disabling the cache: writes go straight to memory");
  must_write(env, reg::kCtrl, ctrl_value(false, 2, false), "CTRL");
  push_pool(env, 30, pool, mix);
  if (!env.drain()) return;
  must_write(env, reg::kCtrl, ctrl_value(true, 2, false), "CTRL");
  env.readback();
  evict_sets(env, 2, slice, sets, 8192);
  dram_check_now(env, pool, "after eviction");
}

// Register rules of the specification: reset values, field widths, read-only and
// write-one-to-clear behaviour, and every illegal value that must be refused (the error
// log and counter registers are not built yet)
void test_regs_rules(Env& env) {
  env.set_mem_ready(true);
  env.reset();
  if (!env.wait_init()) return;
  char buf[160];
  auto expect = [&](uint16_t addr, uint32_t value, const char* what) {
    bool err = false;
    const uint32_t got = env.apb_read(addr, &err);
    if (got != value || err) {
      snprintf(buf, sizeof(buf), "%s: register %03x reads %08x (PSLVERR %d), expected %08x", what,
               addr, got, err, value);
      env.fault(buf);
    }
  };
  auto legal = [&](uint16_t addr, uint32_t value, const char* what) {
    if (!env.apb_write(addr, value)) {
      snprintf(buf, sizeof(buf), "%s: write of %08x to %03x refused", what, value, addr);
      env.fault(buf);
    }
  };
  auto refused = [&](uint16_t addr, uint32_t value, const char* what) {
    bool err = false;
    const uint32_t before = env.apb_read(addr, &err);
    if (env.apb_write(addr, value)) {
      snprintf(buf, sizeof(buf), "%s: illegal write of %08x to %03x accepted", what, value, addr);
      env.fault(buf);
    }
    const uint32_t after = env.apb_read(addr, &err);
    if (after != before) {
      snprintf(buf, sizeof(buf), "%s: refused write changed %03x from %08x to %08x", what, addr,
               before, after);
      env.fault(buf);
    }
  };

  // Reset values
  constexpr uint16_t kCarCtrl = 0x040;
  constexpr uint16_t kCarBaseLo = 0x044;
  constexpr uint16_t kCarBaseHi = 0x048;
  constexpr uint16_t kCarCmd = 0x04C;
  constexpr uint16_t kMaintCmd = 0x060;
  constexpr uint16_t kMaintStartLo = 0x064;
  constexpr uint16_t kMaintEndHi = 0x070;
  constexpr uint16_t kMaintSel = 0x074;
  constexpr uint16_t kStashBaseLo = 0x080;
  constexpr uint16_t kStashBaseHi = 0x084;
  constexpr uint16_t kStashCfg = 0x088;
  constexpr uint16_t kIrqStatus = 0x014;
  constexpr uint16_t kErrInjBits = 0x144;
  expect(kCarCtrl, 0x1, "CAR_CTRL reset");
  expect(kCarCmd, 0, "CAR_CMD reads zero");
  expect(kMaintCmd, 0, "MAINT_CMD reset");
  expect(kIrqStatus, 0, "IRQ_STATUS reset");
  for (int r = 0; r < 3; r++) {
    expect(kStashCfg + 16 * r, (1u << 4) | (1u << 16), "STASHr_CFG reset");
    expect(kStashBaseLo + 16 * r, 0, "STASHr_BASE_LO reset");
  }

  // Field widths: reserved bits read zero
  legal(kCarCtrl, 0xFFFF0000u | (5u << 12) | (2u << 8) | 16u, "CAR_CTRL");
  expect(kCarCtrl, (5u << 12) | (2u << 8) | 16u, "CAR_CTRL fields");
  legal(kCarBaseHi, 0xFFFFFFFF, "CAR_BASE_HI");
  expect(kCarBaseHi, 0xFF, "CAR_BASE_HI width");
  legal(kMaintSel, 0xFFFFFFFF, "MAINT_SEL");
  expect(kMaintSel, 0x003F1FF7, "MAINT_SEL fields");
  legal(kMaintCmd, 0x31, "MAINT_CMD without START");
  expect(kMaintCmd, 0x31, "MAINT_CMD fields");
  legal(kMaintStartLo, 0x12345678, "MAINT_START_LO");
  expect(kMaintStartLo, 0x12345678, "MAINT_START_LO");
  legal(kMaintEndHi, 0xFFFFFFFF, "MAINT_END_HI");
  expect(kMaintEndHi, 0xFF, "MAINT_END_HI width");
  legal(kErrInjBits, 0xFFFFFFFF, "ERR_INJ_BITS");
  expect(kErrInjBits, 0x01FF01FF, "ERR_INJ_BITS fields");
  legal(reg::kScCfg, 0xFFFFF83F & ~(7u << 8), "SC_CFG with reserved bits");
  expect(reg::kScCfg, 0x3F, "SC_CFG fields");
  legal(reg::kIrqEnable, 0xFFFFFFFF, "IRQ_ENABLE");
  expect(reg::kIrqEnable, 0x3, "IRQ_ENABLE width");
  legal(reg::kPartMask0 + 4, 0xFFFF8001, "PART_MASK1 with reserved bits");
  expect(reg::kPartMask0 + 4, 0x8001, "PART_MASK1 width");

  // Read-only registers ignore writes and answer OKAY
  legal(reg::kId, 0, "ID");
  expect(reg::kId, 0x50544C43, "ID after a write");
  legal(reg::kStatus, 0xFFFFFFFF, "STATUS");
  legal(kIrqStatus, 0x3, "IRQ_STATUS write one to clear");
  expect(kIrqStatus, 0, "IRQ_STATUS after clearing");

  // Illegal values
  refused(reg::kPartMask0 + 12, 0xFFFF0000, "PART_MASK3 empty in its field");
  refused(reg::kScCfg, 13u | (7u << 8), "SC_CFG.SCT_LIMIT 7");
  refused(kCarCtrl, 0, "CAR_CTRL.WAYS 0");
  refused(kCarCtrl, 17, "CAR_CTRL.WAYS 17");
  refused(kCarCtrl, 1u | (3u << 8), "CAR_CTRL.EXIT 3");
  refused(kCarCmd, 0x1, "CAR_CMD.ENTER with the cache disabled");
  refused(kCarCmd, 0x2, "CAR_CMD.EXIT with no window live");
  refused(kCarCmd, 0x3, "CAR_CMD with both bits");
  legal(kMaintCmd, 0x10, "MAINT_CMD with OP 0");
  refused(kMaintCmd, 0x110, "MAINT_CMD.START with OP 0");
  for (int r = 0; r < 3; r++) {
    const uint16_t cfg = kStashCfg + 16 * r;
    refused(cfg, (0u << 4) | (1u << 16), "STASHr_CFG.HDR_LINES 0");
    refused(cfg, (9u << 4) | (1u << 16), "STASHr_CFG.HDR_LINES 9");
    refused(cfg, (2u << 4) | (0u << 16), "STASHr_CFG.NUM_BUFS 0");
    legal(kStashBaseLo + 16 * r, 0x800, "STASHr_BASE_LO 2 KiB aligned");
    refused(cfg, (1u << 31) | 1u | (2u << 4) | (4u << 16), "STASHr_CFG.EN with a 4 KiB buffer at 2 KiB");
    legal(cfg, (1u << 31) | 0u | (2u << 4) | (4u << 16) | (3u << 28), "STASHr_CFG.EN 2 KiB buffers");
    refused(kStashBaseLo + 16 * r, 0x400, "STASHr_BASE_LO misaligning an enabled window");
    legal(kStashBaseHi + 16 * r, 0x12, "STASHr_BASE_HI of an enabled window");
    legal(cfg, (2u << 4) | (4u << 16), "STASHr_CFG disabled again");
  }

  // A set/way command naming a slice that is not enabled
  env.configure(false, 1);
  legal(kMaintSel, 3u << 20, "MAINT_SEL.SLICE 3");
  refused(kMaintCmd, 0x1 | (2u << 4) | (1u << 8), "MAINT_CMD set/way on slice 3 of 2");

  // Interrupt outputs stay low with nothing pending
  if (env.pins.irq_err || env.pins.irq_maint) env.fault("interrupt raised with nothing pending");
  (void)kCarBaseLo;
}

// Reset at random moments of random traffic, an access in the first cycle after each
void test_reset_random(Env& env) {
  for (int round = 0; round < 4 && !env.hung; round++) {
    const int slices_log2 = static_cast<int>(env.rng() % 3);
    const bool enable = env.rng() % 4 != 0;
    if (!bring_up(env, enable, slices_log2)) return;
    stress_knobs(env);
    env.ddr.knobs.lat_max = 250;
    TrafficShape shape;
    shape.base = 0x1000000ULL * (round + 1);
    shape.lines = 200;
    shape.conflict_sets = 3;
    shape.random_part = true;
    push_random(env, 60, shape);
    const uint64_t when = 20 + env.rng() % 2500;
    env.run(when);
    const bool ready = env.rng() % 4 != 0;
    env.note("round %d: reset %llu cycles into traffic, memory %s", round,
             static_cast<unsigned long long>(when), ready ? "ready" : "not ready");
    env.set_mem_ready(ready);
    env.reset(1 + static_cast<int>(env.rng() % 6));
    for (auto& bfm : env.port) bfm->knobs = PortKnobs{};

    // Offered from the first cycle; accepted in the first cycle the ports are ready
    auto rd = env.read(static_cast<int>(env.rng() % kNumPorts), 0x5000 + 0x40 * round, 3, 4,
                       kBurstIncr);
    auto wr = env.write(static_cast<int>(env.rng() % kNumPorts), 0x5000 + 0x40 * round, 0, 4,
                        kBurstIncr, -1, 0, false);

    // Every other round enables the cache while the slices still clear their memories
    const bool early = round % 2 == 1;
    if (early) {
      env.note("enabling the cache during initialization");
      env.configure(true, 2);
    }
    if (!env.wait_done(rd) || !env.wait_done(wr)) return;
    const uint64_t took = std::max(rd->t_accept, wr->t_accept) - env.reset_release;
    env.note("first accesses accepted %llu and %llu cycles after reset",
             static_cast<unsigned long long>(rd->t_accept - env.reset_release),
             static_cast<unsigned long long>(wr->t_accept - env.reset_release));
    if (took > 600) env.fault("ports not ready within 600 cycles of reset");
    if (!env.drain()) return;
    if (!ready) {
      env.set_mem_ready(true);
      env.run(10);
    }
    if (env.apb_read(reg::kCtrl) != ((2u << 1) | (early ? reg::kCtrlEnable : 0))) {
      env.fault("CTRL not as written after reset");
    }
    // Refused accesses reach no slice, so only served ones can fill the cache
    const uint32_t want = reg::kStatusIdle | ((early && ready) ? 0 : reg::kStatusEmpty);
    const uint32_t status = env.apb_read(reg::kStatus) & (reg::kStatusEmpty | reg::kStatusIdle);
    if (status != want) {
      char buf[128];
      snprintf(buf, sizeof(buf), "STATUS reads %02x after a reset and two accesses, expected %02x",
               status, want);
      env.fault(buf);
    }
    env.configure(true, early ? 2 : slices_log2);
    push_random(env, 20, shape);
    if (!env.drain()) return;
    env.readback();
  }
}

// Memory-ready falls and rises again under traffic
void test_mem_ready_toggle(Env& env) {
  if (!bring_up(env, true, 2)) return;
  for (auto& bfm : env.port) {
    bfm->knobs.ar_gap = 30;
    bfm->knobs.aw_gap = 30;
    bfm->knobs.r_stall = 20;
    bfm->knobs.b_stall = 20;
  }
  env.ddr.knobs.lat_min = 60;
  env.ddr.knobs.lat_max = 200;
  TrafficShape shape;
  shape.lines = 300;
  shape.conflict_sets = 4;
  shape.random_part = true;
  push_random(env, 80, shape);
  for (int i = 0; i < 4 && !env.hung; i++) {
    env.run(300 + env.rng() % 500);
    const uint64_t low = 50 + env.rng() % 600;
    env.note("memory-ready low for %llu cycles", static_cast<unsigned long long>(low));
    env.set_mem_ready(false);
    env.run(low);
    env.set_mem_ready(true);
  }
  if (!env.drain()) return;
  env.readback();
}

// Memory-ready falls while accepted misses still wait for an MSHR: they must wait and
// complete with OKAY, because the check is made when the address is accepted
void test_mem_ready_fall(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  std::vector<uint64_t> lines;
  for (uint64_t line = 0x300000; lines.size() < 48; line++) {
    if (slice_of(line, 2) == 0) lines.push_back(line);
  }
  std::vector<TxnPtr> txns;
  for (size_t i = 0; i < lines.size(); i++) {
    const int p = static_cast<int>(i % kNumPorts);
    if (i % 3 == 2) {
      txns.push_back(env.write(p, lines[i] * kLineBytes + 8, 0, 3, kBurstIncr, -1, 0, true));
    } else {
      txns.push_back(env.read(p, lines[i] * kLineBytes, 3, 4, kBurstIncr));
    }
  }
  const uint64_t start = env.cycle;
  auto all_accepted = [&] {
    for (const auto& t : txns) {
      if (!t->accepted) return false;
    }
    return true;
  };
  while (!all_accepted() && env.cycle - start < 2000 && !env.hung) env.step();
  env.run(20);
  int waiting = 0;
  for (const auto& t : txns) waiting += !t->done;
  env.note("%zu accesses accepted with memory ready, %d still open, %llu memory reads issued",
           txns.size(), waiting, static_cast<unsigned long long>(env.ddr.reads));
  env.set_mem_ready(false);
  env.run(300);
  env.set_mem_ready(true);
  if (!env.drain()) return;
  int refused = 0;
  for (const auto& t : txns) {
    bool error = t->write ? t->bresp != kRespOkay : false;
    for (uint8_t resp : t->rresp) error = error || resp != kRespOkay;
    refused += error;
  }
  env.note("%d of %zu accesses accepted while memory was ready got SLVERR", refused, txns.size());

  // Bursts of four lines whose later lines, or write data, come after the fall
  for (auto& bfm : env.port) bfm->knobs.w_gap = 90;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 100;
  txns.clear();
  for (int i = 0; i < 6; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t addr = 0x5400000 + static_cast<uint64_t>(p) * 0x10000 + i * 0x100;
      txns.push_back(env.write(p, addr, 15, 4, kBurstIncr, i % 4, 0, (i % 2) == 0));
      txns.push_back(env.read(p, addr + 0x8000, 15, 4, kBurstIncr, i % 4));
    }
  }
  const uint64_t second = env.cycle;
  while (!all_accepted() && env.cycle - second < 2000 && !env.hung) env.step();
  waiting = 0;
  for (const auto& t : txns) waiting += t->write && !t->wlast_sent;
  env.note("%zu bursts accepted with memory ready, %d writes still sending data", txns.size(),
           waiting);
  env.set_mem_ready(false);
  env.run(300);
  env.set_mem_ready(true);
  for (auto& bfm : env.port) bfm->knobs = PortKnobs{};
  if (!env.drain()) return;
  env.readback();
}

// Memory-ready falls while the manager port offers AR, AW and W that memory has not taken:
// as on any AXI4 port, the offered transfers must stay until taken
void test_mem_ready_pending(Env& env) {
  if (!bring_up(env, false, 2)) return;
  env.ddr.knobs.ar_stall = 100;
  env.ddr.knobs.aw_stall = 100;
  env.ddr.knobs.w_stall = 100;
  for (int i = 0; i < 8; i++) {
    env.write(i % kNumPorts, 0x8800000 + static_cast<uint64_t>(i) * 0x1040, 3, 4, kBurstIncr);
    env.read((i + 2) % kNumPorts, 0x8900000 + static_cast<uint64_t>(i) * 0x1040, 3, 4, kBurstIncr);
  }
  env.run(150);
  env.note("manager port offers AR %d, AW %d, W %d when memory-ready falls", env.pins.m.arvalid,
           env.pins.m.awvalid, env.pins.m.wvalid);
  if (!env.pins.m.arvalid || !env.pins.m.awvalid) {
    env.fault("the manager port offered no AR or AW before memory-ready fell");
  }
  env.set_mem_ready(false);
  env.run(200);
  env.set_mem_ready(true);
  env.run(20);
  env.ddr.knobs = DdrKnobs{};
  if (!env.drain()) return;
  check_dram(env);
  env.readback();
}

// R1: read of an absent line, then a partial write of it a few cycles later
void test_review_rd_wr(Env& env) {
  const int slice = static_cast<int>(env.seed % 4);
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = 80;
  env.ddr.knobs.lat_max = 160;
  std::vector<uint64_t> lines;
  for (int set = 20; set < 32; set++) {
    for (uint64_t line : slice_set_lines(2, slice, set, 4, 5)) lines.push_back(line);
  }
  TrafficShape background;
  background.base = 0x7000000;
  background.lines = 256;
  int n = 0;
  for (uint64_t line : lines) {
    const int gap = n % 7;
    const int reader = static_cast<int>(env.rng() % kNumPorts);
    const int writer = (n % 3 == 0) ? reader : static_cast<int>(env.rng() % kNumPorts);
    env.read(reader, line * kLineBytes, 3, 4, kBurstIncr);
    if (n % 4 == 0) env.random_txn(static_cast<int>(env.rng() % kNumPorts), background);
    env.run(gap);
    const int size = static_cast<int>(env.rng() % 4);
    const uint64_t offset = (env.rng() % 64) & ~((1ULL << size) - 1);
    if (n % 5 == 4) {
      env.write(writer, line * kLineBytes + offset, 3, size, kBurstFixed, -1, 0, false);
    } else {
      env.write(writer, line * kLineBytes + offset, 0, size, kBurstIncr, -1, 0, true);
    }
    env.run(env.rng() % 3);
    n++;
  }
  if (!env.drain()) return;
  for (uint64_t line : lines) {
    if (env.ddr.line_reads[line] != 1) {
      char buf[128];
      snprintf(buf, sizeof(buf), "line %09llx fetched %d times for a read and a write",
               static_cast<unsigned long long>(line), env.ddr.line_reads[line]);
      env.fault(buf);
    }
  }
  env.readback();
}

// R4: a mask change lands between victim selection and install
void test_review_mask_install(Env& env) {
  if (!bring_up(env, true, 0)) return;
  const int latency = 120;
  std::vector<int> sets;
  std::vector<uint64_t> all;
  int round = 0;
  for (int offset = -4; offset <= 16 && !env.hung; offset++, round++) {
    const int set = 64 + round;
    sets.push_back(set);
    env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = latency;
    set_mask(env, 0, 0xFFFF);

    // Sixteen dirty lines fill the set
    const std::vector<uint64_t> held = slice_set_lines(0, 0, set, kWays, 1);
    for (int i = 0; i < kWays; i++) env.write(i % kNumPorts, held[i] * kLineBytes, 3, 4);
    if (!env.drain()) return;

    // One to four misses; the mask changes around the first fill
    const std::vector<uint64_t> misses = slice_set_lines(0, 0, set, 1 + (round + static_cast<int>(env.seed)) % 4, 100);
    const uint32_t new_mask = (round % 3 == 0) ? (3u << (1 + round % 14)) : (1u << (1 + round % 15));
    for (size_t m = 0; m < misses.size(); m++) {
      env.read(static_cast<int>(m), misses[m] * kLineBytes, 3, 4, kBurstIncr);
    }
    const uint64_t reads = env.ddr.reads;
    while (env.ddr.reads == reads && !env.hung) env.step();
    const uint64_t fill = env.cycle + latency;
    while (static_cast<int64_t>(env.cycle) < static_cast<int64_t>(fill) + offset && !env.hung) {
      env.step();
    }
    set_mask(env, 0, new_mask);
    if (!env.drain()) return;
    set_mask(env, 0, 0xFFFF);

    // Write every line once more
    for (int i = 0; i < kWays; i++) {
      env.write(i % kNumPorts, held[i] * kLineBytes + 16 * (i % 4), 0, 4, kBurstIncr, -1, 0);
    }
    for (uint64_t miss : misses) env.write(1, miss * kLineBytes + 32, 0, 4, kBurstIncr, -1, 0);
    if (!env.drain()) return;
    for (uint64_t line : held) all.push_back(line);
    for (uint64_t miss : misses) all.push_back(miss);
  }

  // Push every line out and compare DRAM, then read them back
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  evict_sets(env, 0, 0, sets, 200);
  dram_check_now(env, all, "after a mask write near a fill");
  for (uint64_t line : all) env.read(2, line * kLineBytes, 3, 4, kBurstIncr);
  env.drain();
}

// DR1, second half: writes to every line of a full set while a fill's
// allocation pass picks one of them as its victim
void test_victim_race(Env& env) {
  if (!bring_up(env, true, 0)) return;
  const int latency = 100;
  std::vector<int> sets;
  std::vector<uint64_t> all;
  int round = 0;
  for (int offset = -10 + static_cast<int>(env.seed % 2); offset <= 16 && !env.hung;
       offset += 2) {
    for (int dirty = 0; dirty < 2 && !env.hung; dirty++, round++) {
      const int set = 128 + round;
      sets.push_back(set);
      env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = latency;
      const std::vector<uint64_t> held = slice_set_lines(0, 0, set, kWays, 1);
      for (int i = 0; i < kWays; i++) {
        if (dirty) {
          env.write(i % kNumPorts, held[i] * kLineBytes, 3, 4);
        } else {
          env.read(i % kNumPorts, held[i] * kLineBytes, 3, 4, kBurstIncr);
        }
      }
      if (!env.drain()) return;

      // A miss, then partial writes to every held line around its fill
      const uint64_t miss = slice_set_lines(0, 0, set, 1, 100)[0];
      env.read(0, miss * kLineBytes, 3, 4, kBurstIncr);
      const uint64_t reads = env.ddr.reads;
      while (env.ddr.reads == reads && !env.hung) env.step();
      const int64_t fill = static_cast<int64_t>(env.cycle) + latency;
      while (static_cast<int64_t>(env.cycle) < fill + offset - 4 && !env.hung) env.step();
      for (int i = 0; i < kWays; i++) {
        const int size = static_cast<int>(env.rng() % 5);
        const uint64_t at = (env.rng() % 64) & ~((1ULL << size) - 1);
        env.write(i % kNumPorts, held[i] * kLineBytes + at, 0, size, kBurstIncr, -1, 0);
        if (i % kNumPorts == kNumPorts - 1) env.step();
      }
      if (!env.drain()) return;
      for (uint64_t line : held) all.push_back(line);
      all.push_back(miss);
    }
  }
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  evict_sets(env, 0, 0, sets, 200);
  dram_check_now(env, all, "after writes racing a victim choice");
  for (uint64_t line : all) env.read(3, line * kLineBytes, 3, 4, kBurstIncr);
  env.drain();
}

// Few IDs on hot lines: bursts across lines and slices, large WRAP bursts that visit a
// line twice, same-ID order of data and responses
void test_id_order_hot(Env& env) {
  if (!bring_up(env, true, 2)) return;
  stress_knobs(env);
  env.ddr.knobs.lat_max = 250;
  for (auto& bfm : env.port) bfm->knobs.w_first = 40;
  const uint64_t base = 0x2400000 + 0x40 * (env.seed % 8);
  for (int i = 0; i < 90; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const int id = static_cast<int>(env.rng() % 2);
      const uint8_t part = static_cast<uint8_t>(env.rng() % 8);
      const uint64_t line = env.rng() % 12;
      const int kind = static_cast<int>(env.rng() % 6);
      if (kind < 2) {
        // WRAP of 128 or 256 bytes starting inside a line
        const int len = (env.rng() % 2) ? 15 : 7;
        const uint64_t addr = base + line * kLineBytes + 16 * (1 + env.rng() % 3);
        if (kind == 0) {
          env.write(p, addr, len, 4, kBurstWrap, id, part, (env.rng() % 2) == 0);
        } else {
          env.read(p, addr, len, 4, kBurstWrap, id, part);
        }
      } else if (kind < 4) {
        // INCR over two to four lines, unaligned
        const int size = 2 + static_cast<int>(env.rng() % 3);
        const uint64_t addr = base + line * kLineBytes + (env.rng() % 64);
        const int len = page_len(addr, static_cast<int>((64 + env.rng() % 192) >> size), size);
        if (kind == 2) {
          env.write(p, addr, len, size, kBurstIncr, id, part, (env.rng() % 2) == 0);
        } else {
          env.read(p, addr, len, size, kBurstIncr, id, part);
        }
      } else {
        // FIXED on one address
        const uint64_t addr = base + line * kLineBytes + 8 * (env.rng() % 8);
        if (kind == 4) {
          env.write(p, addr, static_cast<int>(env.rng() % 16), 3, kBurstFixed, id, part, false);
        } else {
          env.read(p, addr, static_cast<int>(env.rng() % 16), 3, kBurstFixed, id, part);
        }
      }
    }
  }
  if (!env.drain()) return;
  env.readback();
}

// Reference model self-test: once a read has returned one of two overlapping writes, a
// later read must not return the other, and an in-flight write once seen stays seen
void test_model_order(Env& env) {
  RefModel model;
  uint64_t serial = 1000;
  auto make = [&serial](bool write, int port, uint8_t value, uint64_t start, uint64_t end) {
    auto t = std::make_shared<AxiTxn>();
    t->write = write;
    t->port = port;
    t->id = static_cast<uint8_t>(port);
    t->addr = 0x1000;
    t->len = 0;
    t->size = 4;
    t->serial = serial++;
    t->t_issue = start;
    t->t_accept = start;
    t->t_done = end;
    SubBeat data;
    data.fill(value);
    if (write) {
      t->wdata.push_back(data);
      t->wstrb.push_back(0xFFFF);
    } else {
      t->rdata.push_back(data);
      t->rresp.push_back(kRespOkay);
    }
    return t;
  };
  auto read = [&](uint8_t value, uint64_t start, uint64_t end) {
    auto t = make(false, 4, value, start, end);
    model.read_start(*t);
    return model.read_end(*t).size();
  };
  auto older = make(true, 0, 0xA1, 10, 50);
  auto newer = make(true, 1, 0xB2, 20, 40);
  model.write_start(*older);
  model.write_start(*newer);
  model.write_end(*newer);
  model.write_end(*older);
  if (read(0xB2, 60, 70) != 0) env.fault("model refused a write that may land last");
  if (read(0xA1, 80, 90) == 0) env.fault("model let a read return a write already overwritten");
  if (read(0xB2, 100, 110) != 0) env.fault("model refused the surviving write");

  auto flying = make(true, 2, 0xC3, 120, 400);
  model.write_start(*flying);
  if (read(0xC3, 130, 140) != 0) env.fault("model refused an in-flight write");
  if (read(0xB2, 150, 160) == 0) env.fault("model let a read go back behind a seen write");
  model.write_end(*flying);
  env.note("model order checks done");
}

}  // namespace

const std::map<std::string, TestFn>& corner_tests() {
  static const std::map<std::string, TestFn> tests = {
      {"hot_set", test_hot_set},
      {"model_order", test_model_order},
      {"conflict_stress", test_conflict_stress},
      {"conflict_stress_s1", test_conflict_stress_s1},
      {"bank_conflict", test_bank_conflict},
      {"b_then_read", test_b_then_read},
      {"one_line", test_one_line},
      {"way_alloc", test_way_alloc},
      {"mshr_exhaust", test_mshr_exhaust},
      {"wbb_pressure", test_wbb_pressure},
      {"all_full", test_all_full},
      {"all_slices_full", test_all_slices_full},
      {"big_bursts", test_big_bursts},
      {"status_idle", test_status_idle},
      {"regs_rules", test_regs_rules},
      {"ddr_aw_after_w", test_ddr_aw_after_w},
      {"mask_churn", test_mask_churn},
      {"mem_error_many", test_mem_error_many},
      {"reset_random", test_reset_random},
      {"mem_ready_toggle", test_mem_ready_toggle},
      {"mem_ready_fall", test_mem_ready_fall},
      {"mem_ready_pending", test_mem_ready_pending},
      {"review_rd_wr", test_review_rd_wr},
      {"review_mask_install", test_review_mask_install},
      {"victim_race", test_victim_race},
      {"id_order_hot", test_id_order_hot},
  };
  return tests;
}
